class ppl_test_cover_scaling extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("cover_scaling", env);
  endfunction

  // A single sample of 2^(bits-1) gives the load peak exactly that many bits. Bit 16 needs an
  // inverse job, whose load turns a Q of -32768 into +32768.
  function ppl_tb_job peak_job(ppl_tb_size_t size, int unsigned bits);
    ppl_tb_job   job = env.gen.legal_size(size, bits == 16, "zero");
    ppl_sample_t sample = '0;
    int unsigned where = env.rng.range(0, job.span_size() - 1);
    if (bits == 16) sample.q = -16'sd32768;
    else if (bits > 0) sample.i = 16'sd1 <<< (bits - 1);
    env.mem.write_word(job.src_sample_addr(where), sample);
    job.stimulus = $sformatf("one sample of %0d bits", bits);
    return job;
  endfunction

  // Full-scale DC grows by 8 / 4 per radix-8 pass, so without shifts the operands of the fourth
  // pass of 4,096 points clamp, and the output of 512 points clamps at the conversion.
  function ppl_tb_job unshifted_job(ppl_tb_size_t size, string stimulus);
    ppl_tb_job job = env.gen.legal_size(size, env.rng.chance(50), stimulus);
    job.desc.mode = ModeFixed;
    job.desc.schedule = '0;
    job.desc.schedule_reserved = '0;
    return job;
  endfunction

  task body();
    // first pass of radix 2, 4 and 8
    ppl_tb_size_t first_sizes[3] = '{
        ppl_tb_sizes::make(4, 1),
        ppl_tb_sizes::make(2, 1),
        ppl_tb_sizes::make(3, 1)
    };

    // later passes of radix 8, 3 and 5
    ppl_tb_size_t later_sizes[$] = '{
        ppl_tb_sizes::make(2, 1, 1),
        ppl_tb_sizes::make(5, 1),
        ppl_tb_sizes::make(3, 1, 1),
        ppl_tb_sizes::make(6, 1),
        ppl_tb_sizes::make(3, 2, 1),
        ppl_tb_sizes::make(2, 5),
        ppl_tb_sizes::make(2, 1, 3),
        ppl_tb_sizes::make(9)
    };
    string stimuli[$] = '{
        "zero",
        "gauss",
        "gauss_low",
        "uniform",
        "dc",
        "dc_negative",
        "alternate",
        "impulse_last",
        "q_min",
        "pair_max",
        "tone_max",
        "tone_sign"
    };
    ppl_tb_job jobs[$];
    ppl_tb_job fixed[$];
    int unsigned saturated = 0;

    env.setup_rings(6, 6);
    env.sw.enable();

    foreach (first_sizes[s])
      for (int unsigned bits = 0; bits <= 16; bits++)
        jobs.push_back(peak_job(first_sizes[s], bits));

    foreach (later_sizes[s])
      foreach (stimuli[k]) begin
        env.gen.tone_bin = env.rng.range(1, int'(ppl_tb_sizes::points(later_sizes[s])) - 1);
        env.gen.tone_inverse = env.rng.chance(50);
        jobs.push_back(env.gen.legal_size(later_sizes[s], env.rng.chance(50), stimuli[k]));
      end

    // fixed mode without shifts
    fixed.push_back(unshifted_job(ppl_tb_sizes::make(12), "dc"));
    fixed.push_back(unshifted_job(ppl_tb_sizes::make(9), "dc_negative"));
    fixed.push_back(unshifted_job(ppl_tb_sizes::make(3, 4, 1), "tone_sign"));
    foreach (fixed[k]) jobs.push_back(fixed[k]);

    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 8);
    expect_success(jobs);

    foreach (fixed[k]) if (fixed[k].sat_count != 0) saturated++;
    fail_if(saturated == 0, "no fixed-mode job saturated");
    $display("cover_scaling: %0d jobs, %0d of %0d fixed-mode jobs saturated", jobs.size(),
             saturated, fixed.size());
  endtask
endclass
