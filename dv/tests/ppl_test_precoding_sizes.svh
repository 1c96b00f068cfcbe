class ppl_test_precoding_sizes extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("precoding_sizes", env);
  endfunction

  task body();
    ppl_tb_size_q sizes = env.gen.precoding_sizes;
    string stimuli[4] = '{"gauss", "gauss", "uniform", "gauss_low"};
    ppl_tb_job jobs[$];

    fail_if(sizes.size() != 53, $sformatf("%0d precoding sizes listed", sizes.size()));
    env.setup_rings(5, 5);
    env.sw.enable();

    // every size in both directions, in seeded order
    foreach (sizes[k])
      for (int inverse = 0; inverse < 2; inverse++)
        jobs.push_back(env.gen.legal_size(sizes[k], inverse[0], stimuli[env.rng.range(0, 3)]));
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 6);
    expect_success(jobs);
  endtask
endclass
