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
    bit inverse = 0;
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
    inverse = jobs[$].inverse();

    // then every job differs from the one before in size, direction or both
    for (int unsigned k = 0; k < 72; k++) begin
      int unsigned change = env.rng.range(0, 2);
      if (change != 1) begin
        ppl_tb_size_t next;
        do next = env.gen.random_size(); while (next == size);
        if (ppl_tb_sizes::precoding(next) != ppl_tb_sizes::precoding(size)) crossings++;
        size = next;
      end
      if (change != 0) inverse = !inverse;
      jobs.push_back(env.gen.legal_size(size, inverse, "gauss"));
    end
    fail_if(crossings < 8, $sformatf("only %0d changes of size class drawn", crossings));
    env.sw.run_jobs(jobs);
    expect_success(jobs);
  endtask
endclass
