class ppl_test_backpressure extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("backpressure", env);
  endfunction

  // one error response somewhere in the phase, for the scoreboard to account for
  function void inject(ppl_tb_job jobs[$]);
    ppl_tb_fault fault = env.fault_on(jobs[$urandom_range(jobs.size()-1)]);
    if (!fault.randomize()) ppl_tb_log::error("randomize() found no fault");
    env.mem.add_fault(fault);
  endfunction

  task body();
    ppl_tb_rand  knob = env.rng.spawn();
    int unsigned precoding_total = 0;
    for (int unsigned phase = 0; phase < 40; phase++) begin
      ppl_tb_job jobs[$];
      int unsigned count = knob.range(4, 14);
      int unsigned precoding = 0;

      // new rings, bus timing and software habits every phase
      env.mem.set_random(knob);
      env.lite.max_delay = knob.range(0, 6);
      env.setup_rings(knob.range(1, 5), knob.range(1, 5));
      env.sw.find = ppl_tb_find_e'(knob.range(0, 2));
      env.sw.enable(env.sw.find == FindByIrq, 0);
      env.sw.cons_batch = knob.range(1, 4);
      env.sw.consume_gap = knob.chance(20) ? knob.range(1, 200) : 0;
      env.gen.precoding_pct = 25 * knob.range(0, 4);
      for (int unsigned k = 0; k < count; k++) begin
        if (knob.chance(10)) jobs.push_back(env.gen.random_rejected());
        else if (knob.chance(20)) jobs.push_back(env.gen.random_legal());
        else jobs.push_back(env.gen.small_legal());
        if (jobs[$].checks() == ErrNone && jobs[$].precoding()) precoding++;
      end
      precoding_total += precoding;
      if (knob.chance(30)) inject(jobs);
      env.sw.run_jobs(jobs, knob.range(1, 8));
      $display(
          "backpressure: phase %0d, %0d jobs (%0d precoding), rings %0d/%0d, latency %0d..%0d, ready %0d/%0d/%0d, valid %0d/%0d",
          phase, count, precoding, env.sw.dring_log2, env.sw.cring_log2, env.mem.latency_min,
          env.mem.latency_max, env.mem.ar_ready_pct, env.mem.aw_ready_pct, env.mem.w_ready_pct,
          env.mem.r_valid_pct, env.mem.b_valid_pct);
    end
    fail_if(precoding_total == 0, "no precoding job drawn");
    fail_if(env.lite.order_count[1] == 0 || env.lite.order_count[2] == 0,
            "register writes never had AW and W apart");
  endtask
endclass
