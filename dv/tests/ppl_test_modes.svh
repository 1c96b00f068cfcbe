class ppl_test_modes extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("modes", env);
  endfunction

  function ppl_tb_job fixed_job(ppl_tb_size_t size, bit overflow);
    string stimuli[3] = '{"gauss", "uniform", "dc"};
    ppl_tb_job job = env.gen.legal_size(size, env.rng.chance(50), stimuli[env.rng.range(0, 2)]);
    env.gen.fixed_schedule(job);

    // small shifts on large inputs make every conversion stage clamp
    if (overflow) begin
      for (int p = 0; p < job.num_passes(); p++)
      job.desc.schedule[3*p+:3] = 3'(env.rng.range(0, 1));
      job.desc.schedule[27:24] = 4'(env.rng.range(0, 2));
      env.gen.fill(job, "uniform");
    end
    return job;
  endfunction

  function ppl_tb_job unscaled_job(ppl_tb_size_t size, bit full_scale);
    ppl_tb_job job = env.gen.legal_size(
        size, env.rng.chance(50), full_scale ? "uniform" : "gauss_low"
    );
    job.desc.mode = ModeUnscaled;
    if (env.rng.chance(50)) job.desc.schedule = 28'(env.rng.next());
    return job;
  endfunction

  task body();
    ppl_tb_size_q sizes;
    ppl_tb_job jobs[$];
    int unsigned saturated = 0;
    foreach (env.gen.ofdm_sizes[k]) sizes.push_back(env.gen.ofdm_sizes[k]);
    foreach (env.gen.precoding_sizes[k]) sizes.push_back(env.gen.precoding_sizes[k]);
    env.setup_rings(5, 5);
    env.sw.enable();

    // every size in fixed mode, with unscaled and dynamic jobs mixed in
    foreach (sizes[k]) begin
      jobs.push_back(fixed_job(sizes[k], env.rng.chance(25)));
      if (env.rng.chance(40)) jobs.push_back(unscaled_job(sizes[k], env.rng.chance(50)));
      if (env.rng.chance(30)) jobs.push_back(env.gen.small_legal());
    end

    // back-to-back switches through all three modes
    for (int unsigned k = 0; k < 12; k++) begin
      ppl_tb_size_t size = env.gen.random_size(1024);
      jobs.push_back(env.gen.legal_size(size, k[0], "gauss"));
      jobs.push_back(fixed_job(size, k[1]));
      jobs.push_back(unscaled_job(size, k[2]));
    end
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 4);
    expect_success(jobs);

    foreach (jobs[k]) begin
      if (jobs[k].desc.mode != ModeDynamic && jobs[k].sat_count != 0) saturated++;
    end
    $display("modes: %0d jobs, %0d in fixed or unscaled mode saturated", jobs.size(), saturated);
    fail_if(saturated == 0, "no job saturated, so SAT_COUNT was never exercised");
  endtask
endclass
