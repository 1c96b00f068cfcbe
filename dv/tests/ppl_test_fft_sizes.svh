class ppl_test_fft_sizes extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("fft_sizes", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    env.setup_rings(4, 4);
    env.sw.enable();
    for (int unsigned round = 0; round < 4; round++)
      for (int unsigned p2 = 7; p2 <= 12; p2++)
        for (int inverse = 0; inverse < 2; inverse++)
          jobs.push_back(env.gen.legal(p2, inverse[0], "gauss"));
    env.sw.run_jobs(jobs, 1);
  endtask
endclass
