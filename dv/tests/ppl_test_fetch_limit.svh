class ppl_test_fetch_limit extends ppl_tb_test;
  localparam int unsigned QueueLimit = 8;
  localparam int unsigned SettleCycles = 4000;

  int unsigned most_ahead;

  function new(ppl_tb_env env);
    super.new("fetch_limit", env);
  endfunction

  function ppl_tb_job next_job();
    if (env.rng.chance(25)) return env.gen.small_legal();
    return env.gen.legal_size(ppl_tb_sizes::make(2, env.rng.range(1, 2)), env.rng.chance(50));
  endfunction

  // A two-slot completion ring left full holds the record of job 2, and a fenced job behind
  // it presents no AR. Only jobs that have entered the load stage leave the eight fetched
  // descriptors the engine keeps, and the fenced job can enter it with its AR held, so
  // DRING_CONS is the jobs seen loading plus eight, or plus nine with the fenced job inside.
  task round(int unsigned dring_log2, int unsigned count, int unsigned fence_at);
    ppl_tb_job jobs[$];
    ppl_tb_job none[$];
    logic [31:0] value;
    int unsigned fetched;
    int unsigned loading = 0;
    int unsigned limit;

    env.setup_rings(dring_log2, 1);
    env.sw.enable();
    for (int unsigned k = 0; k < count; k++) begin
      ppl_tb_job job = next_job();
      if (k == fence_at) job.desc.fence = 1;
      env.sw.post(job);
      jobs.push_back(job);
    end
    env.sw.kick();

    for (int unsigned polls = 0; polls < 5000; polls++) begin
      env.sw.read_reg(RegCringProd, value);
      if (value == 2) break;
      env.cycles(16);
    end
    env.cycles(SettleCycles);
    env.sw.expect_reg(RegCringProd, 2);
    env.sw.read_reg(RegDringCons, value);
    fetched = value[15:0];
    for (int unsigned k = 0; k < count; k++) if (jobs[k].load_started) loading++;
    limit = loading + 1 + QueueLimit;

    fail_if(jobs[fence_at].load_started, $sformatf(
            "%s: load started before the record of job %0d", jobs[fence_at].describe(), fence_at - 1
            ));
    fail_if(fetched <= fence_at, $sformatf(
            "DRING_CONS %0d, the fenced job %0d was never fetched", fetched, fence_at));
    fail_if(fetched != env.sb.fetched_count, $sformatf(
            "DRING_CONS %0d with %0d descriptors returned on the bus", fetched, env.sb.fetched_count
            ));
    fail_if(fetched < loading + QueueLimit && fetched < count, $sformatf(
            "DRING_CONS %0d with %0d jobs loaded and %0d descriptors posted, the queue of eight never filled",
            fetched,
            loading,
            count
            ));
    fail_if(fetched > limit, $sformatf(
            "DRING_CONS %0d with job %0d held by its fence and %0d jobs loaded, at most %0d allowed",
            fetched,
            fence_at,
            loading,
            limit
            ));
    if (fetched > fence_at + 1 && fetched - fence_at - 1 > most_ahead)
      most_ahead = fetched - fence_at - 1;
    $display(
        "fetch_limit: ring of %0d, %0d descriptors posted, fence at %0d, DRING_CONS %0d, %0d jobs loaded",
        1 << dring_log2, count, fence_at, fetched, loading);

    // the ring frees and every job completes
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    expect_success(jobs);
    env.sw.expect_reg(RegDringCons, count);
  endtask

  task body();
    round(5, 24, 3);
    round(4, 16, 3);
    round(5, 30, 4);
    round(5, 20, 3);
    $display("fetch_limit: at most %0d descriptors fetched behind a held fenced job", most_ahead);
  endtask
endclass
