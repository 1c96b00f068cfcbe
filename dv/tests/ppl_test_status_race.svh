class ppl_test_status_race extends ppl_tb_test;
  // record responses come late enough to aim a register write at them
  localparam int unsigned ResponseDelay = 24;
  localparam int MaxOffset = 3;
  localparam int unsigned MeetRepeats = 4;

  // edges from a record's B handshake to IRQ_STATUS, ERR_STATUS and irq_o
  localparam int unsigned SetLatency = 2;

  // the window once, then the meet and its neighbours until the meet has MeetRepeats runs
  int offsets[$];

  // irq_o latencies
  longint unsigned set_latency;
  longint unsigned clear_latency;

  // ERR_STATUS update cycles, as the last read accept that returns the old value
  longint unsigned err_set_latency;
  longint unsigned err_clear_latency;
  longint unsigned err_post_latency;

  int unsigned failures;
  int unsigned met[2];
  int unsigned err_met;
  int unsigned kept;
  int unsigned cleared;

  function new(ppl_tb_env env);
    super.new("status_race", env);
  endfunction

  function void plan_offsets();
    for (int offset = -MaxOffset; offset <= MaxOffset; offset++) offsets.push_back(offset);
    for (int unsigned round = 1; round < MeetRepeats; round++)
    for (int offset = -1; offset <= 1; offset++) offsets.push_back(offset);
  endfunction

  function ppl_tb_job next_job();
    if (env.rng.chance(50)) return env.gen.rejected("mode");
    return env.gen.legal_size(ppl_tb_sizes::make(2, 1), env.rng.chance(50));
  endfunction

  // failing record write
  function void fail_record(ppl_tb_job job);
    ppl_tb_fault fault = env.fault_on(null);
    int unsigned slot = job.number % (1 << env.sw.cring_log2);
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == slot;
        })
      ppl_tb_log::error("randomize() found no record fault");
    env.mem.add_fault(fault);
    failures++;
  endfunction

  // write posted at a falling edge
  task post_at(longint unsigned cycle, logic [LiteAddrWidth-1:0] addr, logic [31:0] data,
               output ppl_tb_lite_txn txn);
    txn = new();
    txn.write = 1;
    txn.addr = addr;
    txn.data = data;
    txn.eager = 1;
    @(negedge env.vif.clk);
    if (cycle > env.vif.cycle + 1000) begin
      ppl_tb_log::error($sformatf("write aimed at cycle %0d from cycle %0d", cycle, env.vif.cycle));
      cycle = env.vif.cycle;
    end
    if (env.vif.cycle > cycle)
      ppl_tb_log::error($sformatf(
                        "write aimed at cycle %0d posted in cycle %0d", cycle, env.vif.cycle));
    while (env.vif.cycle < cycle) @(negedge env.vif.clk);
    env.lite.post(txn);
  endtask

  task finish_write(ppl_tb_lite_txn txn, ppl_tb_job job);
    for (int unsigned polls = 0; polls < 10000 && !(txn.done && job.record_acked); polls++)
      env.cycles(1);
    fail_if(!txn.done || !job.record_acked, $sformatf(
            "%s: write of 0x%03h or the record response never finished", job.describe(), txn.addr));
    fail_if(txn.resp != RespOkay, $sformatf("write of 0x%03h returned %0d", txn.addr, txn.resp));
    env.cycles(8);
  endtask

  task collect();
    int unsigned handled;
    for (int unsigned polls = 0; env.sw.pending() != 0 && polls < 2000; polls++) begin
      env.sw.producer_pass(handled);
      if (handled == 0) env.cycles(8);
    end
    fail_if(env.sw.pending() != 0, "records missing after their responses");
    if (env.sw.consumed != env.sw.cons_written) env.sw.free_records();
  endtask

  task quiet_irq();
    env.lite.write_ok(RegIrqStatus, 3);
    env.cycles(4);
    fail_if(env.vif.irq !== 1'b0, "irq_o high after IRQ_STATUS was cleared");
  endtask

  // latency calibration
  task calibrate();
    longint unsigned sets  [$];
    longint unsigned clears[$];
    env.sw.enable(1, 0);
    for (int unsigned k = 0; k < 4; k++) begin
      ppl_tb_job jobs[$];
      ppl_tb_lite_txn txn;
      longint unsigned start;
      longint unsigned rise;
      longint unsigned fall;
      quiet_irq();
      start = env.vif.cycle;
      jobs.push_back(next_job());
      env.sw.run_jobs(jobs);
      for (int unsigned polls = 0; polls < 10000 && !jobs[0].record_acked; polls++) env.cycles(1);
      env.cycles(8);
      rise = edge_after(irq_rises, start);
      fail_if(rise == 0 || rise < jobs[0].record_b_cycle, $sformatf(
              "irq_o rose in cycle %0d, record response in cycle %0d", rise, jobs[0].record_b_cycle
              ));
      sets.push_back(rise - jobs[0].record_b_cycle);
      fail_if(rise != jobs[0].record_b_cycle + SetLatency, $sformatf(
              "irq_o rose %0d edges after the record's B handshake, expected %0d",
              longint'(rise) - longint'(jobs[0].record_b_cycle),
              SetLatency
              ));
      post_at(env.vif.cycle + 1, RegIrqStatus, 1, txn);
      start = env.vif.cycle;
      while (!txn.done) env.cycles(1);
      env.cycles(8);
      fall = edge_after(irq_falls, start);
      fail_if(fall == 0, "irq_o stayed high after CPL was cleared");
      clears.push_back(fall - start);
      check_clear_edge(fall, txn, "CPL");
    end
    set_latency   = sets[0];
    clear_latency = clears[0];
    foreach (sets[k]) begin
      fail_if(sets[k] != set_latency || clears[k] != clear_latency, $sformatf(
              "irq_o latencies vary: %0d and %0d cycles after a record response, %0d and %0d after a write",
              set_latency,
              sets[k],
              clear_latency,
              clears[k]
              ));
    end
    $display("status_race: irq_o rises %0d cycles after a record response, falls %0d after a write",
             set_latency, clear_latency);
  endtask

  // The write before has had its B, so the commit is one edge after the AW and W handshakes.
  function void check_clear_edge(longint unsigned fall, ppl_tb_lite_txn txn, string field);
    fail_if(fall != 0 && fall != txn.accept_cycle + 1, $sformatf(
            "irq_o fell %0d edges after the AW and W handshakes of the IRQ_STATUS.%s clear, expected 1",
            longint'(fall) - longint'(txn.accept_cycle),
            field
            ));
  endfunction

  // A W1C write of CPL or ERR aimed at the cycle the job's record sets it. The set must
  // survive a clear in the same or an earlier cycle, so irq_o rises for every record.
  task irq_trial(bit error, int offset);
    ppl_tb_job job = next_job();
    ppl_tb_lite_txn txn;
    longint unsigned start;
    longint unsigned due;
    longint unsigned clear_cycle;
    longint unsigned set_cycle;
    longint unsigned fall;
    logic [31:0] status;
    bit expected;
    string field = error ? "ERR" : "CPL";

    quiet_irq();
    start = env.vif.cycle;
    env.sw.post(job);
    if (error) fail_record(job);
    env.sw.kick();
    record_due(job, due);
    if (due == 0) return;
    clear_cycle = due + set_latency + longint'(offset);
    post_at(clear_cycle - clear_latency, RegIrqStatus, error ? 2 : 1, txn);
    finish_write(txn, job);

    set_cycle = edge_after(irq_rises, start);
    if (set_cycle == 0) begin
      ppl_tb_log::error($sformatf(
                        "%s: IRQ_STATUS.%s lost, record response in cycle %0d, clear in cycle %0d",
                        job.describe(),
                        field,
                        job.record_b_cycle,
                        clear_cycle
                        ));
    end else begin
      fail_if(set_cycle != job.record_b_cycle + SetLatency, $sformatf(
              "%s: irq_o rose %0d edges after the record's B handshake, expected %0d",
              job.describe(),
              longint'(set_cycle) - longint'(job.record_b_cycle),
              SetLatency
              ));
      expected = clear_cycle <= set_cycle;
      if (clear_cycle == set_cycle) met[error]++;
      if (!expected) begin
        fall = edge_after(irq_falls, set_cycle);
        fail_if(fall == 0, $sformatf(
                "IRQ_STATUS.%s never cleared, the clear was due in cycle %0d", field, clear_cycle));
        fail_if(
            fall != 0 && fall != clear_cycle, $sformatf(
            "IRQ_STATUS.%s clear took effect in cycle %0d, expected %0d", field, fall, clear_cycle
            ));
        check_clear_edge(fall, txn, field);
      end
      fail_if((env.vif.irq === 1'b1) != expected, $sformatf(
              "%s: irq_o is %b with IRQ_STATUS.%s set in cycle %0d and cleared in cycle %0d",
              job.describe(),
              env.vif.irq,
              field,
              set_cycle,
              clear_cycle
              ));
      env.sw.read_reg(RegIrqStatus, status);
      fail_if(status != (error ? {30'b0, expected, 1'b1} : {31'b0, expected}), $sformatf(
              "%s: IRQ_STATUS 0x%0h after a set in cycle %0d and a clear of %s in cycle %0d",
              job.describe(),
              status,
              set_cycle,
              field,
              clear_cycle
              ));
    end
    collect();
  endtask

  // unraced record failure
  task arm(ref bit [15:0] first_index);
    ppl_tb_job job = next_job();
    env.sw.post(job);
    fail_record(job);
    env.sw.kick();
    collect();
    first_index = 16'(job.number);
    env.sw.expect_reg(RegErrStatus, {first_index, 16'h0001});
    env.sw.expect_reg(RegErrCount, failures);
    quiet_irq();
  endtask

  // back-to-back reads of one register
  function void post_reads(logic [LiteAddrWidth-1:0] addr, int unsigned count,
                           ref ppl_tb_lite_txn reads[$]);
    reads.delete();
    for (int unsigned k = 0; k < count; k++) begin
      ppl_tb_lite_txn txn = new();
      txn.addr  = addr;
      txn.eager = 1;
      reads.push_back(txn);
      env.lite.post(txn);
    end
  endfunction

  // Narrow the update cycle to low..high from reads that saw the old or the new value.
  // A read accepted in the update cycle still returns the old value.
  task bracket(ref ppl_tb_lite_txn reads[$], input logic [31:0] old_value,
               input logic [31:0] new_value, input longint unsigned origin, input string what,
               ref longint low, ref longint high);
    bit seen_new = 0;
    for (int unsigned polls = 0; polls < 2000 && !reads[$].done; polls++) env.cycles(1);
    foreach (reads[k]) begin
      longint accept = longint'(reads[k].accept_cycle) - longint'(origin);
      if (!reads[k].done || reads[k].resp != RespOkay) begin
        ppl_tb_log::error($sformatf("%s: ERR_STATUS poll %0d failed", what, k));
      end else if (reads[k].rdata == old_value) begin
        fail_if(seen_new, $sformatf(
                "%s: ERR_STATUS read 0x%08h again after 0x%08h", what, old_value, new_value));
        if (accept > low) low = accept;
      end else if (reads[k].rdata == new_value) begin
        seen_new = 1;
        if (accept - 1 < high) high = accept - 1;
      end else begin
        ppl_tb_log::error($sformatf(
                          "%s: ERR_STATUS read 0x%08h, expected 0x%08h or 0x%08h",
                          what,
                          reads[k].rdata,
                          old_value,
                          new_value
                          ));
      end
    end
  endtask

  // ERR_STATUS set and clear cycles, polled at shifted phases until each is exact
  task calibrate_err(ref bit [15:0] first_index);
    longint set_low = -1000;
    longint set_high = 1000;
    longint clear_low = -1000;
    longint clear_high = 1000;
    longint post_offset = 0;
    env.sw.enable(0, 1);
    for (
        int unsigned phase = 0;
        phase < 8 && (set_low != set_high || clear_low != clear_high);
        phase++
    ) begin
      ppl_tb_job job = next_job();
      ppl_tb_lite_txn reads[$];
      ppl_tb_lite_txn txn;
      longint unsigned due;
      longint unsigned posted;

      env.lite.write_ok(RegErrStatus, 1);
      env.sw.post(job);
      fail_record(job);
      env.sw.kick();
      record_due(job, due);
      if (due == 0) return;
      while (env.vif.cycle < due - 8 + phase) @(negedge env.vif.clk);
      post_reads(RegErrStatus, 40, reads);
      for (int unsigned polls = 0; polls < 2000 && !job.record_acked; polls++) env.cycles(1);
      if (!job.record_acked) begin
        ppl_tb_log::error($sformatf("%s: no B handshake for the record", job.describe()));
        return;
      end
      bracket(reads, {first_index, 16'h0000}, {16'(job.number), 16'h0001}, job.record_b_cycle,
              "record failure", set_low, set_high);
      collect();
      first_index = 16'(job.number);

      post_at(env.vif.cycle + 1, RegErrStatus, 1, txn);
      posted = env.vif.cycle;
      env.cycles(phase);
      post_reads(RegErrStatus, 12, reads);
      while (!txn.done) env.cycles(1);
      fail_if(txn.resp != RespOkay, "ERR_STATUS clear failed");
      bracket(reads, {first_index, 16'h0001}, {first_index, 16'h0000}, txn.accept_cycle,
              "CPL_WRITE_ERR clear", clear_low, clear_high);
      if (phase == 0) post_offset = longint'(txn.accept_cycle) - longint'(posted);
      fail_if(longint'(txn.accept_cycle) - longint'(posted) != post_offset,
              "ERR_STATUS clear accepted at a varying distance from its post");
      env.sw.expect_reg(RegErrCount, failures);
      quiet_irq();
    end
    if (set_low != set_high || clear_low != clear_high || set_low < 0 || clear_low < 0) begin
      ppl_tb_log::error($sformatf(
                        "ERR_STATUS update cycles not found, set %0d to %0d after the record response, clear %0d to %0d after the write",
                        set_low,
                        set_high,
                        clear_low,
                        clear_high
                        ));
      return;
    end
    err_set_latency   = set_high;
    err_clear_latency = clear_high;
    err_post_latency  = post_offset + clear_high;
    $display(
        "status_race: ERR_STATUS set %0d cycles after a record response, cleared %0d after its write is accepted",
        err_set_latency, err_clear_latency);
    fail_if(err_set_latency != SetLatency, $sformatf(
            "ERR_STATUS set %0d edges after the record's B handshake, expected %0d",
            err_set_latency,
            SetLatency
            ));
    fail_if(err_clear_latency != 1, $sformatf(
            "ERR_STATUS cleared %0d edges after the AW and W handshakes of its write, expected 1",
            err_clear_latency
            ));
  endtask

  // A clear of CPL_WRITE_ERR in the cycle of a new failure or earlier leaves the bit set
  // with the new index. A later clear leaves it clear with the index latched before.
  task err_status_trial(int offset, ref bit [15:0] first_index);
    ppl_tb_job job = next_job();
    ppl_tb_lite_txn txn;
    longint unsigned due;
    longint unsigned set_cycle;
    longint unsigned clear_cycle;
    logic [31:0] value;
    logic [31:0] expected;

    env.sw.post(job);
    fail_record(job);
    env.sw.kick();
    record_due(job, due);
    if (due == 0) return;
    set_cycle = due + err_set_latency;
    post_at(set_cycle + longint'(offset) - err_post_latency, RegErrStatus, 1, txn);
    finish_write(txn, job);
    collect();

    set_cycle   = job.record_b_cycle + err_set_latency;
    clear_cycle = txn.accept_cycle + err_clear_latency;
    if (clear_cycle == set_cycle) err_met++;
    if (clear_cycle <= set_cycle) begin
      expected = {16'(job.number), 16'h0001};
      kept++;
    end else begin
      expected = {first_index, 16'h0000};
      cleared++;
    end
    env.sw.read_reg(RegErrStatus, value);
    fail_if(value != expected, $sformatf(
            "%s: ERR_STATUS 0x%08h with the failure in cycle %0d and the clear in cycle %0d, expected 0x%08h",
            job.describe(),
            value,
            set_cycle,
            clear_cycle,
            expected
            ));
    env.sw.expect_reg(RegErrCount, failures);
    quiet_irq();
    if (clear_cycle <= set_cycle) first_index = 16'(job.number);
    else arm(first_index);
  endtask

  task body();
    bit [15:0] first_index;
    env.setup_rings(3, 3);
    env.mem.b_delay_min = ResponseDelay;
    env.mem.b_delay_max = ResponseDelay;
    plan_offsets();
    fork
      watch_irq();
    join_none
    calibrate();

    env.sw.enable(1, 0);
    foreach (offsets[k]) irq_trial(0, offsets[k]);
    env.sw.enable(0, 1);
    foreach (offsets[k]) irq_trial(1, offsets[k]);

    env.lite.write_ok(RegErrStatus, 1);
    arm(first_index);
    calibrate_err(first_index);
    env.lite.write_ok(RegErrStatus, 1);
    arm(first_index);
    foreach (offsets[k]) err_status_trial(offsets[k], first_index);

    $display(
        "status_race: clears met the set in the same cycle %0d times for CPL and %0d for ERR, CPL_WRITE_ERR kept %0d times, cleared %0d, met %0d",
        met[0], met[1], kept, cleared, err_met);
    foreach (met[e])
      fail_if(met[e] < MeetRepeats, $sformatf(
              "clears of IRQ_STATUS.%s met its set in the same cycle %0d times, planned %0d",
              e ? "ERR" : "CPL",
              met[e],
              MeetRepeats
              ));
    fail_if(err_met < MeetRepeats, $sformatf(
            "clears of CPL_WRITE_ERR met a failure in the same cycle %0d times, planned %0d",
            err_met,
            MeetRepeats
            ));
    fail_if(kept == 0 || cleared == 0,
            "clears of CPL_WRITE_ERR never fell both before and after a failure");
  endtask
endclass
