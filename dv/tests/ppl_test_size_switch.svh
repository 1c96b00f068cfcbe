class ppl_test_size_switch extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("size_switch", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    int unsigned p2 = 7;
    bit inverse = 0;
    env.setup_rings(env.rng.range(5, 12), env.rng.range(5, 12));
    env.sw.enable();

    // every job differs from the one before in size, direction or both
    for (int unsigned k = 0; k < 72; k++) begin
      int unsigned change = env.rng.range(0, 2);
      if (change != 1) begin
        int unsigned next = env.rng.range(7, 11);
        p2 = (next >= p2) ? next + 1 : next;
      end
      if (change != 0) inverse = !inverse;
      jobs.push_back(env.gen.legal(p2, inverse, "gauss"));
    end
    env.sw.run_jobs(jobs);
  endtask
endclass
