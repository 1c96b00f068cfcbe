class ppl_test_record_error extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("record_error", env);
  endfunction

  // errors on the record writes to a run of slots
  function ppl_tb_fault slot_fault(int unsigned first_slot, int unsigned slots, int unsigned count,
                                   logic [1:0] code = RespSlvErr);
    ppl_tb_fault fault = env.fault_on(null);
    if (!fault.randomize() with {
          target == FaultRecord;
          unit == first_slot;
          resp == code;
        })
      ppl_tb_log::error("randomize() found no record fault");
    fault.high  = fault.low + 16 * slots;
    fault.count = count;
    env.mem.add_fault(fault);
    return fault;
  endfunction

  task run_small(int unsigned count);
    ppl_tb_job jobs[$];
    for (int unsigned k = 0; k < count; k++) begin
      env.gen.start("gauss");
      env.gen.item.c_size_weight.constraint_mode(0);
      if (!env.gen.item.randomize() with {
            p2 == 7;
            p3 == 0;
          })
        env.gen.draw_failed("128-point job");
      jobs.push_back(env.gen.finish());
    end
    env.sw.run_jobs(jobs, 3);
  endtask

  task body();
    ppl_tb_fault fault;
    env.setup_rings(4, 2);
    env.sw.enable(0, 1);
    env.sw.find = FindByPhase;

    // one failed record on the first lap, then two more laps
    fault = slot_fault(1, 1, 1);
    run_small(12);
    fail_if(fault.fired != 1, "record fault never fired");
    fail_if(env.sw.records_failed != 1, $sformatf("%0d failed records found", env.sw.records_failed
            ));
    env.sw.expect_reg(RegErrStatus, 32'h0001_0001);
    env.sw.expect_reg(RegErrCount, 1);
    env.sw.expect_reg(RegIrqStatus, 32'h3);
    env.sw.expect_reg(RegCringProd, 12);
    fail_if(env.vif.irq !== 1, "irq_o low with ERR and IRQ_ERR_EN set");

    // clearing ERR drops irq_o, and FIRST_INDEX stays until the next failure
    env.lite.write_ok(RegErrStatus, 32'hFFFF_FFFF);
    env.lite.write_ok(RegIrqStatus, 32'h2);
    env.sw.expect_reg(RegErrStatus, 32'h0001_0000);
    env.sw.expect_reg(RegIrqStatus, 32'h1);
    env.cycles(2);
    fail_if(env.vif.irq !== 0, "irq_o high after ERR was cleared");

    // two failures in a row, the second only visible through CRING_PROD
    fault = slot_fault(2, 2, 2);
    run_small(10);
    fail_if(fault.fired != 2, "record faults never fired");
    fail_if(env.sw.records_failed != 3, $sformatf("%0d failed records found", env.sw.records_failed
            ));
    env.sw.expect_reg(RegErrStatus, 32'h000E_0001);
    env.sw.expect_reg(RegErrCount, 3);

    // failures found by interrupt and CRING_PROD alone, on a busy bus
    env.mem.set_random(env.rng);
    env.lite.write_ok(RegErrStatus, 1);
    env.lite.write_ok(RegIrqStatus, 3);
    env.sw.enable(1, 1);
    env.sw.find = FindByIrq;
    fault = slot_fault(0, 4, 3, RespDecErr);
    fault.skip = 2;
    run_small(14);
    fail_if(fault.fired != 3, "record faults never fired");
    fail_if(env.sw.records_failed != 6, $sformatf("%0d failed records found", env.sw.records_failed
            ));
    fail_if(env.sw.irq_seen == 0, "no interrupt seen");
    env.sw.expect_reg(RegErrStatus, 32'h0018_0001);
    env.sw.expect_reg(RegErrCount, 6);
  endtask
endclass
