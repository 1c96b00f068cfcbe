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

  // error on the beat that carries one given input sample
  function ppl_tb_fault load_fault(ppl_tb_job job, int unsigned sample);
    longint unsigned beat = job.src_sample_addr(sample) & ~longint'(15);
    ppl_tb_fault fault = new(0, beat, beat + 16);
    fault.resp = env.rng.chance(50) ? RespDecErr : RespSlvErr;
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
      big = env.gen.legal(12, round[0], "gauss");
      fault = new(0, big.src_low() + 4 * 2048, big.src_high());
      fault.beat = env.rng.range(0, 15);
      fault.resp = round[0] ? RespDecErr : RespSlvErr;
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
      longint unsigned slot_addr;
      jobs.delete();
      for (int unsigned k = 0; k < 5; k++) jobs.push_back(env.gen.small_legal());
      slot_addr = env.dring_base + 32 * longint'((env.sw.prod + 2) % env.sw.ring_size());
      if (round == 3) fault = new(0, slot_addr, slot_addr + 32);
      else fault = new(0, slot_addr + 16 * (round % 2), slot_addr + 16 * (round % 2) + 16);
      fault.resp = (round == 2) ? RespDecErr : RespSlvErr;
      env.mem.add_fault(fault);
      env.sw.run_jobs(jobs);
      fail_if(fault.fired != 1, "descriptor fault never fired");
      foreach (jobs[k]) expect_code(jobs[k], (k == 2) ? ErrFetch : ErrNone);
    end

    // strided loads, failing on the first, the last or a random sample
    for (int unsigned round = 0; round < 9; round++) begin
      int unsigned stride = (round < 3) ? env.rng.range(
          2, 4
      ) : (round < 6) ? env.rng.range(
          5, 300
      ) : 65535;
      ppl_tb_job victim = env.gen.legal_size(
          env.gen.random_size(), round[0], "gauss", 0, stride, env.gen.random_stride()
      );
      int unsigned last = victim.span_size() - 1;
      fault = load_fault(victim,
                         (round % 3 == 0) ? 0 : (round % 3 == 1) ? last : env.rng.range(0, last));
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
      case (round % 3)
        0: faults.push_back(load_fault(jobs[victim], 0));
        1: faults.push_back(load_fault(jobs[victim], jobs[victim].full_size() - 1));
        default: begin
          faults.push_back(load_fault(jobs[victim], env.rng.range(0, jobs[victim].full_size() - 1)
                           ));
          faults.push_back(load_fault(jobs[victim], env.rng.range(0, jobs[victim].full_size() - 1)
                           ));
        end
      endcase
      env.sw.run_jobs(jobs, env.rng.range(1, 5));
      fail_if(faults[0].fired + faults[$].fired == 0, "load fault never fired");
      foreach (jobs[k]) expect_code(jobs[k], (k == victim) ? ErrLoad : ErrNone);
    end
  endtask
endclass
