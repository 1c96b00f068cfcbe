class ppl_test_rejected extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("rejected", env);
  endfunction

  function ppl_tb_job make(string kind, ppl_err_e intended);
    ppl_tb_job job = env.gen.rejected(kind);
    if (job.checks() != intended)
      ppl_tb_log::error($sformatf("generator made %s with code %0d", kind, job.checks()));
    return job;
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job top_jobs[$];
    ppl_tb_job legal_jobs[$];
    string kinds[$] = '{
        "size_small",
        "size_large",
        "size_p5",
        "size_p2_low",
        "size_too_big",
        "size_p2_one",
        "size_3456",
        "size_3600",
        "size_p2_13",
        "size_p2_12_p3",
        "size_p2_six",
        "size_p2_zero",
        "size_20",
        "size_640",
        "size_6480",
        "size_3888",
        "precoding_stride_zero",
        "precoding_misaligned",
        "precoding_schedule_reserved",
        "stride_high_src",
        "stride_high_dst",
        "mode",
        "schedule_reserved",
        "schedule_field",
        "precoding_schedule_field",
        "stride_src",
        "stride_dst",
        "misaligned_src",
        "misaligned_dst",
        "wild_src",
        "wild_dst",
        "precoding_high_src",
        "precoding_high_dst",
        "fixed",
        "unscaled",
        "stride_two",
        "dst_stride_two",
        "fence",
        "precoding_fixed",
        "precoding_schedule_last",
        "precoding_unscaled",
        "precoding_stride_two",
        "precoding_fence",
        "size_and_mode",
        "mode_and_stride",
        "schedule_and_stride",
        "stride_and_address",
        "address_and_fence",
        "precoding_and_stride"
    };
    ppl_err_e codes[$] = '{
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrSize,
        ErrStride,
        ErrAddress,
        ErrSchedule,
        ErrAddress,
        ErrAddress,
        ErrMode,
        ErrSchedule,
        ErrSchedule,
        ErrSchedule,
        ErrStride,
        ErrStride,
        ErrAddress,
        ErrAddress,
        ErrAddress,
        ErrAddress,
        ErrAddress,
        ErrAddress,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrNone,
        ErrSize,
        ErrMode,
        ErrSchedule,
        ErrStride,
        ErrAddress,
        ErrStride
    };

    env.setup_rings(4, 3);
    env.sw.enable();

    // each rejection between legal jobs, in shuffled order
    for (int unsigned round = 0; round < 4; round++) begin
      int unsigned order[$];
      foreach (kinds[k]) order.push_back(k);
      order.shuffle();
      foreach (order[k]) begin
        jobs.push_back(make(kinds[order[k]], codes[order[k]]));
        if (env.rng.chance(40)) jobs.push_back(env.gen.small_legal());
      end
    end
    env.sw.run_jobs(jobs, 6);

    // modes, strides and fences on small jobs now run
    foreach (jobs[k]) if (jobs[k].check_error == ErrNone) legal_jobs.push_back(jobs[k]);
    expect_success(legal_jobs);

    // the top of the address space, one span there at a time
    top_jobs.push_back(env.gen.legal_at_top(0));
    top_jobs.push_back(env.gen.small_legal());
    env.sw.run_jobs(top_jobs);
    top_jobs.delete();
    top_jobs.push_back(make("high_src", ErrAddress));
    top_jobs.push_back(env.gen.small_legal());
    env.sw.run_jobs(top_jobs);
    top_jobs.delete();
    top_jobs.push_back(env.gen.legal_at_top(1));
    top_jobs.push_back(make("high_dst", ErrAddress));
    env.sw.run_jobs(top_jobs[0:0]);
    env.sw.run_jobs(top_jobs[1:1]);

    // precoding spans ending on the last byte
    for (int output_side = 0; output_side < 2; output_side++) begin
      top_jobs.delete();
      top_jobs.push_back(env.gen.legal_at_top(output_side[0], env.gen.random_precoding_size()));
      top_jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(top_jobs);
      expect_success(top_jobs);
    end
  endtask
endclass
