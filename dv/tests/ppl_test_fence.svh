class ppl_test_fence extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("fence", env);
  endfunction

  // a fenced job whose input is the output of the job before it
  function ppl_tb_job reader_of(ppl_tb_job writer, ppl_tb_size_t size);
    ppl_tb_job job = env.gen.legal_size(
        size, env.rng.chance(50), "gauss", 0, writer.desc.dst_stride, env.gen.random_stride()
    );
    job.desc.src_addr = writer.desc.dst_addr;
    job.desc.fence = 1;
    job.stimulus = "output of the job before";
    return job;
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job probe[$];
    ppl_tb_fault fault;
    longint unsigned plain_delay;
    longint unsigned fenced_delay;
    env.setup_rings(4, 4);
    env.sw.enable();

    // fenced reads of a long job's output, at stride 1 and above
    for (int unsigned round = 0; round < 4; round++) begin
      ppl_tb_size_t size = round[0] ? ppl_tb_sizes::make(3, 4, 1) : ppl_tb_sizes::make(12);
      int unsigned  stride = (round < 2) ? 1 : env.rng.range(2, 7);
      jobs.delete();
      jobs.push_back(env.gen.legal_size(size, round[1], "gauss", 0, 1, stride));
      jobs.push_back(reader_of(jobs[0], size));
      jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(jobs);
      expect_success(jobs);
    end

    // fenced jobs behind failed ones, including a LOAD failure
    env.mem.set_random(env.rng);
    for (int unsigned round = 0; round < 3; round++) begin
      longint unsigned addr;
      jobs.delete();
      jobs.push_back(env.gen.rejected("mode"));
      jobs.push_back(env.gen.legal(12, 0, "gauss"));
      addr  = jobs[1].src_low() + 16 * env.rng.range(0, jobs[1].in_beats() - 1);
      fault = new(0, addr, addr + 16);
      env.mem.add_fault(fault);
      jobs.push_back(env.gen.rejected("stride_dst"));
      jobs.push_back(env.gen.legal_size(env.gen.random_size(), 1, "gauss"));
      jobs[3].desc.fence = 1;
      if (round == 2) jobs[3].desc.src_stride = 0;
      jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(jobs);
      fail_if(jobs[1].final_error() != ErrLoad, "load fault of the job before the fence missed");
      fail_if(jobs[3].final_error() != ((round == 2) ? ErrStride : ErrNone), $sformatf(
              "%s: ended with code %0d", jobs[3].describe(), jobs[3].final_error()));
    end

    // random fences in a stream of mixed jobs
    jobs.delete();
    for (int unsigned k = 0; k < 24; k++) begin
      jobs.push_back(env.rng.chance(30) ? env.gen.strided(env.gen.random_size(), k[0]
                     ) : env.gen.random_legal());
      jobs[k].desc.fence = env.rng.chance(35);
    end
    env.sw.run_jobs(jobs, env.rng.range(2, 8));
    expect_success(jobs);

    // on an idle engine a fenced job starts as soon as an unfenced one
    env.mem.set_performance();
    env.mem.latency_min = 20;
    env.mem.latency_max = 20;
    // a record found by its phase may still owe its write response, so the engine is idle
    // only once STATUS.IDLE is set
    probe.push_back(env.gen.legal(9, 0, "gauss"));
    env.sw.wait_idle();
    env.sw.run_jobs(probe);
    plain_delay = probe[0].first_ar_cycle - env.sw.kick_cycle;
    probe.delete();
    probe.push_back(env.gen.legal(9, 0, "gauss"));
    probe[0].desc.fence = 1;
    env.sw.wait_idle();
    env.sw.run_jobs(probe);
    fenced_delay = probe[0].first_ar_cycle - env.sw.kick_cycle;
    $display("fence: first input read %0d cycles after the kick, %0d when fenced", plain_delay,
             fenced_delay);
    fail_if(
        fenced_delay > plain_delay + 4, $sformatf(
        "fenced job on an idle engine waited %0d cycles, unfenced %0d", fenced_delay, plain_delay));
  endtask
endclass
