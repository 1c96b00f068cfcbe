class ppl_test_corners extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("corners", env);
  endfunction

  task body();
    string stimuli[$] = '{"dc", "dc_negative", "alternate", "impulse_last"};
    ppl_tb_job jobs[$];
    env.setup_rings(4, 4);
    env.sw.enable();
    foreach (stimuli[s])
      for (int unsigned p2 = 7; p2 <= 12; p2++)
        for (int inverse = 0; inverse < 2; inverse++)
          jobs.push_back(env.gen.legal(p2, inverse[0], stimuli[s]));
    env.sw.run_jobs(jobs, 4);
  endtask
endclass
