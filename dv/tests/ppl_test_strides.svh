class ppl_test_strides extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("strides", env);
  endfunction

  task body();
    int unsigned edges[$] = '{1, 2, 4, 5, 65535};
    ppl_tb_job   jobs [$];
    env.setup_rings(4, 4);
    env.sw.enable();

    // every pair of class-edge strides
    foreach (edges[s]) begin
      foreach (edges[d]) begin
        int unsigned input_stride = edges[s];
        int unsigned output_stride = edges[d];
        env.gen.start("gauss");
        env.gen.item.vary_strides();
        env.gen.limit_size(1024);
        if (!env.gen.item.randomize() with {
              `PPL_TB_POINTS <= 1024;
              src_stride == input_stride;
              dst_stride == output_stride;
            })
          env.gen.draw_failed("job at edge strides");
        jobs.push_back(env.gen.finish());
      end
    end
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 4);
    expect_success(jobs);

    // random strides at every size class, then on a busy bus
    for (int unsigned phase = 0; phase < 2; phase++) begin
      jobs.delete();
      if (phase == 1) env.mem.set_random(env.rng);
      for (int unsigned k = 0; k < 16; k++) begin
        env.gen.start("gauss");
        env.gen.item.vary_strides();
        env.gen.item.c_stride_weight.constraint_mode(1);
        if (!env.gen.item.randomize()) env.gen.draw_failed("strided job");
        jobs.push_back(env.gen.finish());
      end
      jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(12), 1, "gauss", 0, 3, 65535));
      jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(3, 4, 1), 0, "gauss", 0, 65535, 2));
      env.sw.run_jobs(jobs, env.rng.range(1, 6));
      expect_success(jobs);
    end

    // spans that end on the last bytes below 2^40, one at a time
    foreach (edges[s]) begin
      for (int output_side = 0; output_side < 2; output_side++) begin
        jobs.delete();
        jobs.push_back(env.gen.legal_at_top(output_side[0], env.gen.random_size(512), edges[s]));
        jobs.push_back(env.gen.small_legal());
        env.sw.run_jobs(jobs);
        expect_success(jobs);
      end
    end
  endtask
endclass
