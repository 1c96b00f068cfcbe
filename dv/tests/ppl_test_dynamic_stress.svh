class ppl_test_dynamic_stress extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("dynamic_stress", env);
  endfunction

  task body();
    string stimuli[$] = '{"dc", "dc_negative", "alternate", "tone_max", "tone_sign", "pair_max"};
    ppl_tb_size_q sizes;
    ppl_tb_job jobs[$];
    int unsigned pick = env.rng.range(0, stimuli.size() - 1);
    foreach (env.gen.ofdm_sizes[k]) sizes.push_back(env.gen.ofdm_sizes[k]);
    foreach (env.gen.precoding_sizes[k]) sizes.push_back(env.gen.precoding_sizes[k]);
    env.setup_rings(5, 5);
    env.sw.enable();

    // two worst-case inputs per size and direction, and Q at -32768 on every inverse
    foreach (sizes[k]) begin
      int unsigned points = int'(ppl_tb_sizes::points(sizes[k]));
      for (int inverse = 0; inverse < 2; inverse++) begin
        for (int unsigned draw = 0; draw < 2; draw++) begin
          env.gen.tone_bin = env.rng.range(0, points - 1);
          env.gen.tone_inverse = inverse[0];
          jobs.push_back(env.gen.legal_size(sizes[k], inverse[0], stimuli[pick%stimuli.size()]));
          pick++;
        end
      end
      jobs.push_back(env.gen.legal_size(sizes[k], 1, "q_min"));
    end
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 6);
    expect_success(jobs);
    foreach (jobs[k])
      fail_if(jobs[k].sat_count != 0, $sformatf(
              "%s: the reference model saturates in dynamic mode", jobs[k].describe()));
  endtask
endclass
