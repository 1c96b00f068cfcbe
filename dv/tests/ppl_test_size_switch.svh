class ppl_test_size_switch extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("size_switch", env);
  endfunction

  function ppl_tb_job job_of(int unsigned p2, int unsigned p3, int unsigned p5, bit inverse);
    return env.gen.legal_size(ppl_tb_sizes::make(p2, p3, p5), inverse, "gauss");
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_size_t size;
    bit direction = 0;
    int unsigned crossings = 0;
    env.setup_rings(env.rng.range(5, 12), env.rng.range(5, 12));
    env.sw.enable();

    // largest and smallest of each class next to each other
    jobs.push_back(job_of(2, 1, 0, 0));
    jobs.push_back(job_of(12, 0, 0, 1));
    jobs.push_back(job_of(2, 1, 0, 1));
    jobs.push_back(job_of(3, 4, 1, 0));
    jobs.push_back(job_of(7, 0, 0, 1));
    jobs.push_back(job_of(10, 1, 0, 0));
    jobs.push_back(job_of(3, 4, 1, 1));
    jobs.push_back(job_of(2, 6, 0, 0));
    jobs.push_back(job_of(12, 0, 0, 0));
    jobs.push_back(job_of(2, 1, 1, 1));
    size = jobs[$].exponents();
    direction = jobs[$].inverse();

    // then every job differs from the one before in size, direction or both
    for (int unsigned k = 0; k < 72; k++) begin
      int unsigned change = env.rng.range(0, 2);
      env.gen.start("gauss");
      if (change == 1) env.gen.item.c_size_weight.constraint_mode(0);
      if (size == ppl_tb_sizes::make(12)) env.gen.item.full_pct = 0;
      if (!env.gen.item.randomize() with {
            (p2 == size.p2 && p3 == size.p3 && p5 == size.p5) == (change == 1);
            inverse == (direction ^ (change != 0));
          })
        env.gen.draw_failed("switched job");
      jobs.push_back(env.gen.finish());
      if (jobs[$].precoding() != ppl_tb_sizes::precoding(size)) crossings++;
      size = jobs[$].exponents();
      direction = jobs[$].inverse();
    end
    fail_if(crossings < 8, $sformatf("only %0d changes of size class drawn", crossings));
    env.sw.run_jobs(jobs);
    expect_success(jobs);
  endtask
endclass
