class ppl_test_perf extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("perf", env);
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job none[$];
    longint unsigned cycles;
    env.mem.set_performance();
    env.lite.max_delay = 0;
    env.setup_rings(3, 3);
    env.sw.enable();
    env.sw.find = FindByProducer;
    for (int unsigned k = 0; k < 4; k++) begin
      jobs.push_back(env.gen.legal(12, 0, "gauss"));
      env.sw.post(jobs[k]);
    end

    // from the DRING_PROD write to the B of the fourth record
    env.sw.kick();
    env.sw.run_jobs(none);
    cycles = jobs[3].record_b_cycle - env.sw.kick_cycle;
    $display("perf four_4096: %0d cycles", cycles);
    $display("perf: peak outstanding reads %0d, writes %0d", env.mem.max_reads_seen,
             env.mem.max_writes_seen);
  endtask
endclass
