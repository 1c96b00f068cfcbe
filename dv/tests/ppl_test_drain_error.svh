class ppl_test_drain_error extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("drain_error", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    env.setup_rings(4, 4);
    env.sw.enable();

    for (int unsigned round = 0; round < 20; round++) begin
      ppl_tb_job victim = env.gen.legal_size(env.gen.random_size(), round[0], "gauss");
      longint unsigned beat = victim.dst_low() + 16 * env.rng.range(0, victim.out_beats() - 1);
      ppl_tb_fault fault = new(1, beat, (round % 4 == 3) ? victim.dst_high() : beat + 16);

      // every fourth round two bursts fail, and from round four on the bus is busy
      if (round >= 4) env.mem.set_random(env.rng);
      fault.count = (round % 4 == 3) ? 2 : 1;
      fault.resp  = (round % 2 == 1) ? RespDecErr : RespSlvErr;
      env.mem.add_fault(fault);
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
      ppl_tb_job victim = env.gen.legal_size(
          env.gen.random_size(
              1024
          ),
          round[0],
          "gauss",
          0,
          env.gen.random_stride(),
          (round < 4) ? env.rng.range(
              2, 4
          ) : env.rng.range(
              5, 65535)
      );
      int unsigned sample = env.rng.range(0, victim.span_size() - 1);
      longint unsigned beat = victim.dst_sample_addr(sample) & ~longint'(15);
      ppl_tb_fault fault = new(1, beat, beat + 16);
      fault.resp = round[1] ? RespDecErr : RespSlvErr;
      env.mem.add_fault(fault);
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
