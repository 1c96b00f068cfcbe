class ppl_test_modes extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("modes", env);
  endfunction

  // small shifts on large inputs make every conversion stage clamp
  function ppl_tb_job fixed_job(ppl_tb_size_t size, bit overflow);
    string stimuli[3] = '{"gauss", "uniform", "dc"};
    env.gen.start(overflow ? "uniform" : stimuli[env.rng.range(0, 2)]);
    env.gen.item.c_size_weight.constraint_mode(0);
    env.gen.item.c_dynamic.constraint_mode(0);
    if (!env.gen.item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          mode == ModeFixed;
          overflow -> (pass_shift & 24'hDB_6DB6) == 0 && out_shift <= 2;
        })
      env.gen.draw_failed("fixed-mode job");
    return env.gen.finish();
  endfunction

  function ppl_tb_job unscaled_job(ppl_tb_size_t size, bit full_scale);
    env.gen.start(full_scale ? "uniform" : "gauss_low");
    env.gen.item.c_size_weight.constraint_mode(0);
    env.gen.item.c_dynamic.constraint_mode(0);
    if (!env.gen.item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          mode == ModeUnscaled;
        })
      env.gen.draw_failed("unscaled job");
    return env.gen.finish();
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
