class ppl_test_drain_error extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("drain_error", env);
  endfunction

  // error on the beat of one output sample, whose burst may carry a single sample
  function ppl_tb_fault output_fault(ppl_tb_job job, logic [1:0] code);
    ppl_tb_fault fault = env.fault_on(job);
    if (!fault.randomize() with {
          target == FaultOutput;
          resp == code;
        })
      ppl_tb_log::error("randomize() found no output fault");
    env.mem.add_fault(fault);
    return fault;
  endfunction

  task body();
    ppl_tb_job jobs[$];
    env.setup_rings(4, 4);
    env.sw.enable();

    for (int unsigned round = 0; round < 20; round++) begin
      ppl_tb_job   victim = env.gen.random_legal();
      ppl_tb_fault fault = output_fault(victim, (round % 2 == 1) ? RespDecErr : RespSlvErr);

      // every fourth round two bursts fail, and from round four on the bus is busy
      if (round >= 4) env.mem.set_random(env.rng);
      if (round % 4 == 3) begin
        fault.high  = victim.dst_high();
        fault.count = 2;
      end
      jobs.delete();
      jobs.push_back(env.gen.small_legal());
      jobs.push_back(victim);
      jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(jobs);
      fail_if(fault.fired == 0, "output fault never fired");
      fail_if(victim.final_error() != ErrDrain, "victim job did not end with DRAIN");
      fail_if(jobs[0].final_error() != ErrNone || jobs[2].final_error() != ErrNone,
              "a neighbour of the DRAIN job failed");
    end

    // strided outputs, where a failed burst may carry a single sample
    for (int unsigned round = 0; round < 8; round++) begin
      int unsigned input_stride = env.gen.random_stride();
      ppl_tb_job   victim;
      ppl_tb_fault fault;
      env.gen.start("gauss");
      env.gen.item.vary_strides();
      env.gen.limit_size(1024);
      if (!env.gen.item.randomize() with {
            `PPL_TB_POINTS <= 1024;
            inverse == round[0];
            src_stride == input_stride;
            round < 4 -> dst_stride inside {[2 : 4]};
            round >= 4 -> dst_stride >= 5;
          })
        env.gen.draw_failed("strided victim");
      victim = env.gen.finish();
      fault  = output_fault(victim, round[1] ? RespDecErr : RespSlvErr);
      jobs.delete();
      jobs.push_back(victim);
      jobs.push_back(env.gen.strided(env.gen.random_size(512), round[2]));
      env.sw.run_jobs(jobs);
      fail_if(fault.fired == 0, "strided output fault never fired");
      fail_if(victim.final_error() != ErrDrain, "strided victim did not end with DRAIN");
      fail_if(jobs[1].final_error() != ErrNone, "the neighbour of a strided DRAIN job failed");
    end

    // output errors are not completion write errors
    env.sw.expect_reg(RegIrqStatus, 32'h1);
    env.sw.expect_reg(RegErrStatus, 0);
    env.sw.expect_reg(RegErrCount, 0);
  endtask
endclass
