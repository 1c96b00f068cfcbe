typedef enum int {
  CutAddress,
  CutData,
  CutBoth,
  CutResponse
} ppl_test_cut_e;

class ppl_test_reset_cut extends ppl_tb_test;
  localparam int unsigned RecordDelay = 16;
  localparam int unsigned Stages = 4;
  localparam int MaxOffset = 3;
  localparam int unsigned MeetRepeats = 4;

  logic [LiteAddrWidth-1:0] targets[$] = '{
      RegCtrl,
      RegDringBaseLo,
      RegCringBaseHi,
      RegDringProd,
      RegCringCons,
      RegIrqStatus,
      12'h024
  };
  string stage_names[Stages] = '{
      "with AW taken",
      "with W taken",
      "with AW and W taken",
      "with B presented"
  };
  int unsigned stages_seen[Stages];
  int unsigned error_responses_cut;
  int unsigned records_taken;
  int unsigned records_pending;
  // runs by offset, and those whose record response was taken before reset
  int unsigned offset_runs[int];
  int unsigned offset_taken[int];

  bit b_seen;
  logic [1:0] b_resp;

  function new(ppl_tb_env env);
    super.new("reset_cut", env);
  endfunction

  task watch_b();
    forever begin
      @(negedge env.vif.clk);
      if (env.vif.rst_n && env.vif.lite_rsp.b_valid && !b_seen) begin
        b_seen = 1;
        b_resp = env.vif.lite_rsp.b_resp;
      end
    end
  endtask

  task check_reset_values(string when);
    logic [LiteAddrWidth-1:0] regs[$] = '{
        RegCtrl,
        RegStatus,
        RegDringBaseLo,
        RegDringBaseHi,
        RegDringSize,
        RegDringProd,
        RegDringCons,
        RegCringBaseLo,
        RegCringBaseHi,
        RegCringSize,
        RegCringProd,
        RegCringCons,
        RegIrqStatus,
        RegErrStatus,
        RegErrCount
    };
    logic [31:0] values[$] = '{0, 32'h2, 0, 0, 4, 0, 0, 0, 0, 4, 0, 0, 0, 0, 0};
    foreach (regs[k]) begin
      logic [31:0] value;
      env.sw.read_reg(regs[k], value);
      fail_if(value !== values[k], $sformatf(
              "register 0x%03h reads 0x%08h %s, reset value 0x%08h", regs[k], value, when, values[k]
              ));
    end
    fail_if(env.vif.irq !== 1'b0, $sformatf("irq_o high %s", when));
  endtask

  function logic [31:0] stored(logic [LiteAddrWidth-1:0] addr, logic [31:0] data);
    case (addr)
      RegCtrl: return data & 32'h7;
      RegDringBaseLo: return data & 32'hFFFF_FFE0;
      RegCringBaseHi: return data & 32'hFF;
      RegDringProd, RegCringCons: return data & 32'hFFFF;
      default: return 0;
    endcase
  endfunction

  // A register write cut by reset at one of its stages leaves every register at its reset
  // value and no half of the write behind. The next write, whose AW and W come in any
  // order, must store its own data and be answered once.
  task cut_write();
    ppl_tb_lite_txn txn = new();
    logic [LiteAddrWidth-1:0] addr = targets[env.rng.range(0, targets.size()-1)];
    logic [LiteAddrWidth-1:0] next_addr = targets[env.rng.range(0, 4)];
    logic [31:0] data = 32'(env.rng.next()) | 32'h1;
    logic [31:0] next_data = ~data;
    logic [1:0] resp;
    logic [31:0] value;
    ppl_test_cut_e stage;

    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    b_seen    = 0;
    env.lite.post(txn);
    env.cycles(env.rng.range(0, 5));
    env.assert_reset();
    env.cycles(env.rng.range(1, 4));
    env.release_reset();

    if ((txn.done && !txn.aborted) || !(txn.aw_sent || txn.w_sent)) begin
      env.cycles(2);
      return;
    end
    if (b_seen) stage = CutResponse;
    else if (txn.aw_sent && txn.w_sent) stage = CutBoth;
    else if (txn.w_sent) stage = CutData;
    else stage = CutAddress;
    stages_seen[stage]++;
    if (stage == CutResponse) begin
      logic [1:0] expected = addr == 12'h024 ? RespSlvErr : RespOkay;
      fail_if(
          b_resp !== expected, $sformatf(
          "write of 0x%03h cut with B presented answered %0d, expected %0d", addr, b_resp, expected
          ));
      if (b_resp === RespSlvErr) error_responses_cut++;
    end

    check_reset_values($sformatf("after a write of 0x%03h cut %s", addr, stage_names[stage]));
    env.lite.write(next_addr, next_data, resp);
    fail_if(resp != RespOkay, $sformatf(
            "write of 0x%03h after a write cut %s answered %0d", next_addr, stage_names[stage], resp
            ));
    env.sw.read_reg(next_addr, value);
    fail_if(value != stored(next_addr, next_data), $sformatf(
            "0x%03h reads 0x%08h after a write of 0x%08h that followed a write of 0x%08h cut %s",
            next_addr,
            value,
            next_data,
            data,
            stage_names[stage]
            ));
    env.lite.write_ok(next_addr, 0);
    env.sw.expect_reg(RegId, IdValue);
  endtask

  // record write failure that reset meets
  task cut_record_error(int offset);
    ppl_tb_job job;
    ppl_tb_fault fault = env.fault_on(null);
    longint unsigned due = 0;
    longint unsigned slot_addr;
    logic [31:0] value;
    bit acked;

    env.setup_rings(3, 2);
    env.sw.enable(1, 1);
    env.mem.b_delay_min = RecordDelay;
    env.mem.b_delay_max = RecordDelay;
    job = env.gen.rejected("mode");
    env.sw.post(job);
    slot_addr = env.sw.slot_addr(16'(job.number));
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == 0;
        })
      ppl_tb_log::error("randomize() found no record fault");
    env.mem.add_fault(fault);
    env.sw.kick();
    for (int unsigned polls = 0; polls < 20000 && due == 0; polls++) begin
      @(negedge env.vif.clk);
      foreach (env.mem.responses[k])
      if (env.mem.responses[k].addr == slot_addr) due = env.mem.responses[k].due;
    end
    if (due == 0) begin
      ppl_tb_log::error("record write never reached the memory");
      return;
    end
    while (env.vif.cycle + 1 < due + longint'(offset)) @(negedge env.vif.clk);
    env.assert_reset();
    acked = job.record_acked;
    if (acked) records_taken++;
    else records_pending++;
    offset_runs[offset] = offset_runs.exists(offset) ? offset_runs[offset] + 1 : 1;
    if (acked) offset_taken[offset] = offset_taken.exists(offset) ? offset_taken[offset] + 1 : 1;
    env.cycles(3);
    env.release_reset();
    env.mem.b_delay_min = 0;
    env.mem.b_delay_max = 0;

    check_reset_values($sformatf(
                       "after a record error %s reset (offset %0d)",
                       acked ? "taken before" : "still pending at",
                       offset
                       ));
    env.cycles(200);
    env.sw.read_reg(RegErrCount, value);
    fail_if(value != 0, $sformatf("ERR_COUNT %0d 200 cycles after reset", value));
    env.sw.read_reg(RegIrqStatus, value);
    fail_if(value != 0, $sformatf("IRQ_STATUS 0x%0h 200 cycles after reset", value));
  endtask

  // the error counters start again from zero
  task fresh_failure();
    ppl_tb_job jobs[$];
    ppl_tb_fault fault = env.fault_on(null);
    env.setup_rings(3, 2);
    env.sw.enable(0, 1);
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == 1;
        })
      ppl_tb_log::error("randomize() found no record fault");
    env.mem.add_fault(fault);
    for (int unsigned k = 0; k < 3; k++) jobs.push_back(env.gen.rejected("mode"));
    env.sw.run_jobs(jobs);
    env.sw.wait_idle();
    env.sw.expect_reg(RegErrStatus, 32'h0001_0001);
    env.sw.expect_reg(RegErrCount, 1);
    env.sw.expect_reg(RegIrqStatus, 3);
    fail_if(env.vif.irq !== 1'b1, "irq_o low with ERR and IRQ_ERR_EN set");
    env.lite.write_ok(RegErrStatus, 1);
    env.lite.write_ok(RegIrqStatus, 3);
    env.sw.disable_engine();
  endtask

  task body();
    string line = "reset_cut: writes cut";
    fork
      watch_b();
    join_none
    env.lite.max_delay = 3;
    for (int unsigned attempt = 0; attempt < 400; attempt++) begin
      bit all = error_responses_cut > 0;
      cut_write();
      foreach (stages_seen[s]) if (stages_seen[s] < 3) all = 0;
      if (all) break;
    end
    foreach (stages_seen[s]) begin
      line = {line, $sformatf(" %s %0d,", stage_names[s], stages_seen[s])};
      fail_if(stages_seen[s] == 0, $sformatf("no register write cut %s", stage_names[s]));
    end
    $display("%s and an SLVERR response cut %0d times", line, error_responses_cut);
    fail_if(error_responses_cut == 0, "no SLVERR write response cut by reset");

    record_error_meets();
    fresh_failure();
    $display("reset_cut: record error responses met by reset, %0d taken before it and %0d pending",
             records_taken, records_pending);
    fail_if(records_taken == 0 || records_pending == 0, $sformatf(
            "record error responses: %0d taken before reset, %0d pending at reset",
            records_taken,
            records_pending
            ));
  endtask

  function int unsigned taken_at(int offset);
    return offset_taken.exists(offset) ? offset_taken[offset] : 0;
  endfunction

  // The meet cycles are the last offset at which reset still finds the failed record's
  // response pending and the first at which it was taken. The window is swept once, and
  // then both meet cycles again until each has MeetRepeats runs with the same outcome.
  task record_error_meets();
    int meet = MaxOffset + 1;
    int unsigned pending;
    int unsigned taken;
    for (int offset = -MaxOffset; offset <= MaxOffset; offset++) cut_record_error(offset);
    for (int offset = MaxOffset; offset >= -MaxOffset; offset--)
      if (taken_at(offset) != 0) meet = offset;
    if (meet <= -MaxOffset || meet > MaxOffset) begin
      ppl_tb_log::error($sformatf(
                        "reset never fell between a pending and a taken record response from %0d to %0d cycles after it was due",
                        -MaxOffset,
                        MaxOffset
                        ));
      return;
    end
    for (int unsigned round = 1; round < MeetRepeats; round++) begin
      cut_record_error(meet - 1);
      cut_record_error(meet);
    end

    pending = offset_runs[meet-1] - taken_at(meet - 1);
    taken   = taken_at(meet);
    $display(
        "reset_cut: record response pending at reset %0d times at offset %0d and taken %0d times at offset %0d",
        pending, meet - 1, taken, meet);
    fail_if(pending < MeetRepeats, $sformatf(
            "record response pending at a reset %0d cycles after it was due in %0d of %0d runs, planned %0d",
            meet - 1,
            pending,
            offset_runs[meet-1],
            MeetRepeats
            ));
    fail_if(taken < MeetRepeats, $sformatf(
            "record response taken before a reset %0d cycles after it was due in %0d of %0d runs, planned %0d",
            meet,
            taken,
            offset_runs[meet],
            MeetRepeats
            ));
  endtask
endclass
