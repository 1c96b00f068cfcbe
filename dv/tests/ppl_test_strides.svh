class ppl_test_strides extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("strides", env);
  endfunction

  // the highest aligned base whose span at this stride still ends below 2^40
  function longint unsigned top_base(longint unsigned points, int unsigned stride);
    longint unsigned span = 4 * (points - 1) * stride + 4;
    return (((longint'(1) << AddrWidth) - span) >> 4) << 4;
  endfunction

  function ppl_tb_job at_top(bit output_side, int unsigned stride);
    ppl_tb_size_t size = env.gen.random_size(512);
    ppl_tb_job job = env.gen.legal_size(
        size, env.rng.chance(50), "gauss", 0, output_side ? 1 : stride, output_side ? stride : 1
    );
    if (output_side) begin
      job.desc.dst_addr = top_base(job.full_size(), stride);
      env.gen.prepare_output(job);
    end else begin
      job.desc.src_addr = top_base(job.full_size(), stride);
      env.gen.fill(job, "gauss");
    end
    job.stimulus = $sformatf("%s at the top", output_side ? "output" : "input");
    return job;
  endfunction

  task body();
    int unsigned edges[$] = '{1, 2, 4, 5, 65535};
    ppl_tb_job   jobs [$];
    env.setup_rings(4, 4);
    env.sw.enable();

    // every pair of class-edge strides
    foreach (edges[s])
      foreach (edges[d])
        jobs.push_back(env.gen.legal_size(
                       env.gen.random_size(1024), env.rng.chance(50), "gauss", 0, edges[s], edges[d]
                       ));
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 4);
    expect_success(jobs);

    // random strides at every size class, then on a busy bus
    for (int unsigned phase = 0; phase < 2; phase++) begin
      jobs.delete();
      if (phase == 1) env.mem.set_random(env.rng);
      for (int unsigned k = 0; k < 16; k++)
      jobs.push_back(env.gen.strided(env.gen.random_size(), env.rng.chance(50)));
      jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(12), 1, "gauss", 0, 3, 65535));
      jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(3, 4, 1), 0, "gauss", 0, 65535, 2));
      env.sw.run_jobs(jobs, env.rng.range(1, 6));
      expect_success(jobs);
    end

    // spans that end on the last bytes below 2^40, one at a time
    foreach (edges[s]) begin
      for (int output_side = 0; output_side < 2; output_side++) begin
        jobs.delete();
        jobs.push_back(at_top(output_side[0], edges[s]));
        jobs.push_back(env.gen.small_legal());
        env.sw.run_jobs(jobs);
        expect_success(jobs);
      end
    end
  endtask
endclass
