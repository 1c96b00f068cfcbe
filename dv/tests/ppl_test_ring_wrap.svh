class ppl_test_ring_wrap extends ppl_tb_test;
  localparam int unsigned DringLog2 = 10;
  localparam int unsigned CringLog2 = 9;
  localparam int unsigned CringSlots = 1 << CringLog2;
  localparam int unsigned IndexRange = 1 << 16;
  localparam int unsigned Batch = 128;
  localparam int unsigned SettleCycles = 3000;

  int unsigned legal_jobs;
  int unsigned failures_before;

  function new(ppl_tb_env env);
    super.new("ring_wrap", env);
    cycle_limit = 4_000_000;
  endfunction

  function int unsigned posted();
    return env.sw.descriptors_posted;
  endfunction

  function int unsigned found();
    return env.sw.records_consumed;
  endfunction

  // a few real jobs at the start and on both sides of the wrap
  function bit legal_turn(int unsigned n);
    if (n < 2) return 1;
    return n + 16 >= IndexRange && n < IndexRange + 16 && n % 4 == 1;
  endfunction

  task post_next();
    ppl_tb_job job;
    if (legal_turn(posted())) begin
      if (legal_jobs % 3 == 2) job = env.gen.small_legal();
      else job = env.gen.legal_size(ppl_tb_sizes::make(2, 1), env.rng.chance(50));
      legal_jobs++;
    end else begin
      job = rejected_copy();
    end
    env.sw.post(job);
  endtask

  // records behind CRING_PROD through the software model, which numbers them past 65,535
  task advance(int unsigned target, int unsigned batch);
    int unsigned quiet = 0;
    while (found() < target) begin
      int unsigned handled;
      if (posted() < target && posted() - found() + batch <= CringSlots) begin
        for (int unsigned k = 0; k < batch && posted() < target; k++) post_next();
        env.sw.kick();
      end
      env.sw.producer_pass(handled);
      if (env.sw.consumed != env.sw.cons_written) env.sw.free_records();
      if (handled != 0) begin
        quiet = 0;
        continue;
      end
      quiet += 16;
      env.cycles(16);
      if (quiet > 100000) begin
        ppl_tb_log::error(
            $sformatf(
            "no record for %0d cycles, %0d of %0d descriptors completed", quiet, found(), posted()
            ));
        return;
      end
    end
  endtask

  task expect_indices(string when);
    logic [31:0] value;
    logic [LiteAddrWidth-1:0] regs[4] = '{RegDringProd, RegDringCons, RegCringProd, RegCringCons};
    foreach (regs[k]) begin
      env.sw.read_reg(regs[k], value);
      fail_if(value != 32'(16'(posted())), $sformatf(
              "register 0x%03h reads 0x%08h %s, expected 0x%08h after %0d descriptors",
              regs[k],
              value,
              when,
              32'(16'(posted())),
              posted()
              ));
    end
  endtask

  // The completion ring is left full with its last free slot past the wrap, so the
  // full-ring compare has to work modulo 2^16.
  task full_across_wrap();
    logic [31:0] value;
    int unsigned hold = IndexRange - CringSlots + 5;
    int unsigned limit = hold + CringSlots;
    advance(hold, Batch);
    env.sw.wait_idle();
    expect_indices("before the wrap");
    for (int unsigned k = 0; k < CringSlots + 8; k++) post_next();
    env.sw.kick();
    for (int unsigned polls = 0; polls < 20000; polls++) begin
      env.sw.read_reg(RegCringProd, value);
      if (value[15:0] == 16'(limit)) break;
      env.cycles(16);
    end
    env.cycles(SettleCycles);
    env.sw.expect_reg(RegCringProd, 32'(16'(limit)));
    env.sw.expect_reg(RegCringCons, 32'(16'(hold)));
    fail_if(env.sb.next_record != limit, $sformatf(
            "%0d records written with CRING_CONS %0d on a ring of %0d, expected %0d",
            env.sb.next_record,
            16'(hold),
            CringSlots,
            limit
            ));
    $display("ring_wrap: ring full at record %0d (index %0d) with CRING_CONS %0d", limit,
             16'(limit), 16'(hold));
  endtask

  // a failed record after the wrap latches its 16-bit index
  task failure_after_wrap();
    ppl_tb_fault fault = env.fault_on(null);
    int unsigned slot = posted() % CringSlots;
    int unsigned index = posted();
    failures_before = env.sw.records_failed;
    env.lite.write_ok(RegIrqStatus, 3);
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == slot;
        })
      ppl_tb_log::error("randomize() found no record fault");
    env.mem.add_fault(fault);
    advance(posted() + 3, 3);
    env.sw.wait_idle();
    fail_if(env.sw.records_failed != failures_before + 1, $sformatf(
            "%0d failed records, expected 1", env.sw.records_failed - failures_before));
    env.sw.expect_reg(RegErrStatus, {16'(index), 16'h1});
    env.sw.expect_reg(RegErrCount, 1);
    env.sw.expect_reg(RegIrqStatus, 3);
  endtask

  task body();
    longint unsigned started = env.vif.cycle;
    env.setup_rings(DringLog2, CringLog2);
    env.sw.cons_batch = CringSlots;
    env.sw.enable();

    full_across_wrap();
    advance(IndexRange + 40, 16);
    env.sw.wait_idle();
    expect_indices("after the wrap");
    failure_after_wrap();
    expect_indices("at the end");
    env.sw.disable_engine();
    $display(
        "ring_wrap: %0d descriptors with %0d legal jobs in %0d cycles, indices end at %0d, %0d failed record",
        posted(), legal_jobs, env.vif.cycle - started, 16'(posted()),
        env.sw.records_failed - failures_before);
  endtask
endclass
