class ppl_test_read_update extends ppl_tb_test;
  localparam int unsigned ResponseDelay = 24;
  localparam int MaxOffset = 2;
  localparam int unsigned MeetRepeats = 4;

  // edges from a record's B handshake to its register updates
  localparam int unsigned CringProdLatency = 1;
  localparam int unsigned IrqLatency = 2;

  longint unsigned latency;
  bit calibrated;
  // counter updates as the last read accept that returns the old value
  longint unsigned update_latency[string];
  // reads accepted in the update cycle and in the one after it
  int unsigned at_update[string];
  int unsigned after_update[string];

  function new(ppl_tb_env env);
    super.new("read_update", env);
  endfunction

  // read accepted in the given cycle when the port is free
  task read_at(longint unsigned cycle, logic [LiteAddrWidth-1:0] addr, output ppl_tb_lite_txn txn);
    txn = new();
    txn.addr = addr;
    txn.eager = 1;
    @(negedge env.vif.clk);
    while (env.vif.cycle + 2 < cycle) @(negedge env.vif.clk);
    env.lite.post(txn);
  endtask

  task finish_read(ppl_tb_lite_txn txn);
    for (int unsigned polls = 0; polls < 1000 && !txn.done; polls++) env.cycles(1);
    fail_if(!txn.done || txn.resp != RespOkay, $sformatf("read of 0x%03h failed", txn.addr));
  endtask

  function string counter_key(logic [LiteAddrWidth-1:0] addr, bit error);
    return $sformatf("0x%03h %s", addr, error ? "ERR" : "CPL");
  endfunction

  // ERR_COUNT moves with IRQ_STATUS
  function int unsigned spec_latency(logic [LiteAddrWidth-1:0] addr);
    return (addr == RegCringProd) ? CringProdLatency : IrqLatency;
  endfunction

  // job whose record response is due at a known cycle
  task start_job(bit error, logic [LiteAddrWidth-1:0] addr, output ppl_tb_job job,
                 output logic [31:0] old_value, output logic [31:0] new_value,
                 output longint unsigned due);
    job = env.gen.rejected("mode");
    env.lite.write_ok(RegIrqStatus, 3);
    env.sw.read_reg(addr, old_value);
    case (addr)
      RegIrqStatus: new_value = error ? 32'h3 : 32'h1;
      default: new_value = old_value + 1;
    endcase
    env.sw.post(job);
    if (error) begin
      ppl_tb_fault fault = env.fault_on(null);
      int unsigned slot = job.number % (1 << env.sw.cring_log2);
      if (!fault.randomize() with {
            target == FaultRecord;
            unit == slot;
          })
        ppl_tb_log::error("randomize() found no record fault");
      env.mem.add_fault(fault);
    end
    env.sw.kick();
    record_due(job, due);
  endtask

  // Back-to-back reads from a shifted start until the counter update is pinned to one cycle.
  task calibrate_counter(bit error, logic [LiteAddrWidth-1:0] addr);
    string key = counter_key(addr, error);
    longint low = -1000;
    longint high = 1000;
    int unsigned expected = spec_latency(addr);
    for (int unsigned phase = 0; phase < 8 && low != high; phase++) begin
      ppl_tb_job job;
      ppl_tb_lite_txn reads[$];
      logic [31:0] old_value;
      logic [31:0] new_value;
      longint unsigned due;
      bit seen_new = 0;

      start_job(error, addr, job, old_value, new_value, due);
      if (due == 0) return;
      while (env.vif.cycle < due - 8 + phase) @(negedge env.vif.clk);
      for (int unsigned k = 0; k < 40; k++) begin
        ppl_tb_lite_txn txn = new();
        txn.addr  = addr;
        txn.eager = 1;
        reads.push_back(txn);
        env.lite.post(txn);
      end
      for (int unsigned polls = 0; polls < 2000 && !reads[$].done; polls++) env.cycles(1);
      for (int unsigned polls = 0; polls < 2000 && !job.record_acked; polls++) env.cycles(1);
      if (!job.record_acked) begin
        ppl_tb_log::error($sformatf("%s: no B handshake for the record", job.describe()));
        return;
      end

      // accepts counted from the record's B handshake
      foreach (reads[k]) begin
        longint accept = longint'(reads[k].accept_cycle) - longint'(job.record_b_cycle);
        if (!reads[k].done || reads[k].resp != RespOkay) begin
          ppl_tb_log::error($sformatf("%s: poll %0d failed", key, k));
        end else if (reads[k].rdata == old_value) begin
          fail_if(seen_new, $sformatf("%s: read 0x%0h again after 0x%0h", key, old_value, new_value
                  ));
          if (accept > low) low = accept;
        end else if (reads[k].rdata == new_value) begin
          seen_new = 1;
          if (accept - 1 < high) high = accept - 1;
        end else begin
          ppl_tb_log::error(
              $sformatf(
              "%s: read 0x%0h, expected 0x%0h or 0x%0h", key, reads[k].rdata, old_value, new_value
              ));
        end
      end
      env.cycles(8);
      collect();
    end
    if (low != high || low < 0) begin
      ppl_tb_log::error($sformatf(
                        "%s: update found only between %0d and %0d cycles after the record response",
                        key,
                        low,
                        high
                        ));
      return;
    end
    update_latency[key] = high;
    $display("read_update: register %s updates %0d cycles after the record's B handshake", key,
             high);
    fail_if(high != expected, $sformatf(
            "register %s updated %0d edges after the record's B handshake, expected %0d",
            key,
            high,
            expected
            ));
  endtask

  // A read aimed near the cycle in which a record response sets IRQ_STATUS, and the read
  // right after it. With the interrupt enabled, irq_o rises in the first cycle that holds
  // the new value, so a read accepted up to that edge returns the old value and any later
  // read the new one. CRING_PROD and ERR_COUNT count the same response, and a read accepted
  // up to their own calibrated update cycle must return the old count.
  task trial(bit error, logic [LiteAddrWidth-1:0] addr, int offset);
    ppl_tb_job job;
    ppl_tb_lite_txn first;
    ppl_tb_lite_txn next;
    longint unsigned due;
    longint unsigned rise = 0;
    longint unsigned started;
    longint unsigned update = 0;
    logic [31:0] old_value;
    logic [31:0] new_value;
    string field = error ? "ERR" : "CPL";
    string key = counter_key(addr, error);

    started = env.vif.cycle;
    start_job(error, addr, job, old_value, new_value, due);
    if (due == 0) return;
    if (addr != RegIrqStatus) begin
      if (!update_latency.exists(key)) return;
      update = due + update_latency[key];
    end

    if (calibrated) begin
      read_at(addr == RegIrqStatus ? due + latency + longint'(offset) : update + longint'(offset),
              addr, first);
      finish_read(first);
      next = new();
      next.addr = addr;
      next.eager = 1;
      env.lite.post(next);
      finish_read(next);
    end
    for (int unsigned polls = 0; polls < 2000 && !job.record_acked; polls++) env.cycles(1);
    env.cycles(8);
    rise = edge_after(irq_rises, started);
    if (rise == 0) begin
      ppl_tb_log::error($sformatf("%s: irq_o never rose for IRQ_STATUS.%s", job.describe(), field));
      return;
    end
    if (!job.record_acked) begin
      ppl_tb_log::error($sformatf("%s: no B handshake for the record", job.describe()));
      return;
    end
    fail_if(rise != job.record_b_cycle + IrqLatency, $sformatf(
            "%s: irq_o rose %0d edges after the record's B handshake, expected %0d",
            job.describe(),
            longint'(rise) - longint'(job.record_b_cycle),
            IrqLatency
            ));
    if (!calibrated) begin
      latency = rise - due;
      calibrated = 1;
      $display("read_update: irq_o rises %0d cycles after the record response is due", latency);
      return;
    end
    fail_if(
        rise != due + latency, $sformatf(
        "irq_o rose %0d cycles after the record response was due, earlier %0d", rise - due, latency
        ));

    if (addr == RegIrqStatus) update = rise;
    else update = job.record_b_cycle + update_latency[key];
    if (first.accept_cycle == update) at_update[key]++;
    if (first.accept_cycle == update + 1) after_update[key]++;
    if (addr == RegIrqStatus) begin
      fail_if(first.rdata != ((first.accept_cycle > rise) ? new_value : old_value), $sformatf(
              "IRQ_STATUS read accepted in cycle %0d returned 0x%0h, IRQ_STATUS.%s set at the edge of cycle %0d",
              first.accept_cycle,
              first.rdata,
              field,
              rise
              ));
    end else begin
      fail_if(first.rdata != ((first.accept_cycle > update) ? new_value : old_value), $sformatf(
              "register %s read accepted in cycle %0d returned 0x%0h, old 0x%0h, new 0x%0h, updated in cycle %0d",
              key,
              first.accept_cycle,
              first.rdata,
              old_value,
              new_value,
              update
              ));
    end
    fail_if(next.rdata != new_value, $sformatf(
            "register 0x%03h read after the one accepted in cycle %0d returned 0x%0h, expected 0x%0h",
            addr,
            first.accept_cycle,
            next.rdata,
            new_value
            ));
  endtask

  task collect();
    ppl_tb_job none[$];
    env.sw.find = FindByProducer;
    env.sw.run_jobs(none);
  endtask

  // the window once, then the update cycle and the one after it until each has MeetRepeats
  function void plan_offsets(ref int offsets[$]);
    for (int offset = -MaxOffset; offset <= MaxOffset; offset++) offsets.push_back(offset);
    for (int unsigned round = 1; round < MeetRepeats; round++) begin
      offsets.push_back(0);
      offsets.push_back(1);
    end
  endfunction

  task body();
    logic [LiteAddrWidth-1:0] regs[3] = '{RegIrqStatus, RegCringProd, RegErrCount};
    int offsets[$];
    string keys[$];
    plan_offsets(offsets);
    fork
      watch_irq();
    join_none
    env.setup_rings(4, 4);
    env.mem.b_delay_min = ResponseDelay;
    env.mem.b_delay_max = ResponseDelay;
    env.sw.enable(1, 1);
    env.sw.cons_batch = 1;
    trial(0, RegIrqStatus, 0);
    collect();
    calibrate_counter(0, RegCringProd);
    calibrate_counter(1, RegCringProd);
    calibrate_counter(1, RegErrCount);
    foreach (regs[r]) begin
      for (int error = 0; error < 2; error++) begin
        if (regs[r] == RegErrCount && !error) continue;
        keys.push_back(counter_key(regs[r], error[0]));
        foreach (offsets[k]) begin
          trial(error[0], regs[r], offsets[k]);
          collect();
        end
      end
    end
    env.mem.b_delay_min = 0;
    env.mem.b_delay_max = 0;
    foreach (keys[k]) begin
      int unsigned at = at_update.exists(keys[k]) ? at_update[keys[k]] : 0;
      int unsigned after = after_update.exists(keys[k]) ? after_update[keys[k]] : 0;
      $display("read_update: register %s read in its update cycle %0d times, one cycle later %0d",
               keys[k], at, after);
      fail_if(at < MeetRepeats || after < MeetRepeats, $sformatf(
              "register %s read %0d times in its update cycle and %0d times one cycle later, planned %0d each",
              keys[k],
              at,
              after,
              MeetRepeats
              ));
    end
    fail_if(update_latency.size() != 3, "counter update cycles not calibrated");
  endtask
endclass
