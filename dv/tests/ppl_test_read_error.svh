class ppl_test_read_error extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("read_error", env);
  endfunction

  task expect_code(ppl_tb_job job, ppl_err_e code);
    if (job.final_error() != code)
      ppl_tb_log::error(
          $sformatf(
          "%s: ended with code %0d, test wanted %0d", job.describe(), job.final_error(), code));
  endtask

  // error on the beat that carries the first, the last or a random input sample
  function ppl_tb_fault load_fault(ppl_tb_job job, int unsigned which);
    ppl_tb_fault fault = env.fault_on(job);
    if (!fault.randomize() with {
          target == FaultLoad;
          which == 0 -> unit == 0;
          which == 1 -> unit == points - 1;
        })
      ppl_tb_log::error("randomize() found no load fault");
    env.mem.add_fault(fault);
    return fault;
  endfunction

  // error on one beat of one descriptor in the ring
  function ppl_tb_fault fetch_fault(int unsigned slot, int unsigned round);
    ppl_tb_fault fault = env.fault_on(null);
    if (!fault.randomize() with {
          target == FaultFetch;
          unit >> 1 == slot;
          unit[0] == (round == 1);
          resp == ((round == 2) ? RespDecErr : RespSlvErr);
        })
      ppl_tb_log::error("randomize() found no descriptor fault");
    env.mem.add_fault(fault);
    return fault;
  endfunction

  task body();
    ppl_tb_job   jobs  [$];
    ppl_tb_fault fault;
    ppl_tb_job   big;
    env.setup_rings(4, 4);
    env.sw.enable();

    // R error in mid-load, then an illegal job and a legal one
    for (int unsigned round = 0; round < 2; round++) begin
      big   = env.gen.legal(12, round[0], "gauss");
      fault = env.fault_on(big);
      fault.c_whole_burst.constraint_mode(0);
      if (!fault.randomize() with {
            target == FaultLoad;
            unit == 2048;
            beat >= 0;
            resp == (round[0] ? RespDecErr : RespSlvErr);
          })
        ppl_tb_log::error("randomize() found no mid-load fault");
      fault.high = big.src_high();
      env.mem.add_fault(fault);
      jobs.delete();
      jobs.push_back(big);
      jobs.push_back(env.gen.rejected("mode"));
      jobs.push_back(env.gen.legal(9, 0, "gauss"));
      jobs.push_back(env.gen.legal(12, 1, "gauss"));
      env.sw.run_jobs(jobs);
      fail_if(fault.fired != 1, "load fault never fired");
      expect_code(jobs[0], ErrLoad);
      expect_code(jobs[1], ErrMode);
      expect_code(jobs[2], ErrNone);
      expect_code(jobs[3], ErrNone);
    end

    // R error on one beat of one descriptor in a fetch burst
    for (int unsigned round = 0; round < 4; round++) begin
      jobs.delete();
      for (int unsigned k = 0; k < 5; k++) jobs.push_back(env.gen.small_legal());
      fault = fetch_fault((env.sw.prod + 2) % env.sw.ring_size(), round);
      if (round == 3) fault.high += 16;
      env.sw.run_jobs(jobs);
      fail_if(fault.fired != 1, "descriptor fault never fired");
      foreach (jobs[k]) expect_code(jobs[k], (k == 2) ? ErrFetch : ErrNone);
    end

    // strided loads, failing on the first, the last or a random sample
    for (int unsigned round = 0; round < 9; round++) begin
      int unsigned output_stride = env.gen.random_stride();
      ppl_tb_job   victim;
      env.gen.start("gauss");
      env.gen.item.vary_strides();
      if (!env.gen.item.randomize() with {
            inverse == round[0];
            round < 3 -> src_stride inside {[2 : 4]};
            round >= 3 && round < 6 -> src_stride inside {[5 : 300]};
            round >= 6 -> src_stride == 65535;
            dst_stride == output_stride;
          })
        env.gen.draw_failed("strided victim");
      victim = env.gen.finish();
      fault  = load_fault(victim, round % 3);
      jobs.delete();
      jobs.push_back(env.gen.strided(env.gen.random_size(1024), 0));
      jobs.push_back(victim);
      jobs.push_back(env.gen.strided(env.gen.random_size(1024), 1));
      env.sw.run_jobs(jobs, env.rng.range(1, 3));
      fail_if(fault.fired != 1, "strided load fault never fired");
      foreach (jobs[k]) expect_code(jobs[k], (k == 1) ? ErrLoad : ErrNone);
    end

    // first, last and random beats of loads, with other jobs in flight and a busy bus
    for (int unsigned round = 0; round < 24; round++) begin
      ppl_tb_fault faults[$];
      int unsigned victim = env.rng.range(0, 3);
      env.mem.set_random(env.rng);
      jobs.delete();
      for (int unsigned k = 0; k < 5; k++) jobs.push_back(env.gen.random_legal());
      faults.push_back(load_fault(jobs[victim], round % 3));
      if (round % 3 == 2) faults.push_back(load_fault(jobs[victim], 2));
      env.sw.run_jobs(jobs, env.rng.range(1, 5));
      fail_if(faults[0].fired + faults[$].fired == 0, "load fault never fired");
      foreach (jobs[k]) expect_code(jobs[k], (k == victim) ? ErrLoad : ErrNone);
    end
  endtask
endclass
