class ppl_test_driver_indices extends ppl_tb_test;
  localparam int unsigned WrapJobs = 65_600;
  localparam int unsigned IndexRange = 1 << 16;

  function new(ppl_tb_env env);
    super.new("driver_indices", env);
    cycle_limit = 4_000_000;
  endfunction

  // The first batch is collected by run_jobs with no jobs, which leaves the local
  // DRING_CONS at 0. The second batch fills the ring by that stale copy but not by the
  // register, so post() must not write DRING_PROD.
  task post_after_collect();
    ppl_tb_job none[$];
    bit [15:0] first;
    env.setup_rings(4, 4);
    env.sw.enable();

    for (int unsigned k = 0; k < 8; k++) env.sw.post(rejected_copy());
    env.sw.kick();
    env.sw.run_jobs(none);

    first = env.sw.kicked;
    for (int unsigned k = 0; k < 12; k++) env.sw.post(rejected_copy());
    fail_if(env.sw.kicked != first, $sformatf(
            "post() wrote DRING_PROD %0d with descriptors %0d to %0d held back",
            env.sw.kicked,
            first,
            env.sw.prod - 1
            ));
    env.sw.expect_reg(RegDringProd, 32'(first));

    env.sw.kick();
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    env.sw.expect_reg(RegDringCons, 32'(env.sw.prod));
  endtask

  // A ring full of descriptors that were never announced drains only through the
  // doorbell that post() rings when the test allows it, once, and counts.
  task post_into_full_ring();
    ppl_tb_job none[$];
    bit [15:0] first;
    int unsigned kicks_before;
    env.setup_rings(3, 4);
    env.sw.enable();
    first = env.sw.kicked;
    for (int unsigned k = 0; k < 8; k++) env.sw.post(rejected_copy());
    env.cycles(200);
    env.sw.expect_reg(RegDringCons, 0);

    kicks_before = env.sw.full_kicks;
    env.sw.kick_when_full = 1;
    env.sw.post(rejected_copy());
    env.sw.kick_when_full = 0;
    fail_if(env.sw.full_kicks != kicks_before + 1, $sformatf(
            "post() into a ring full of %0d unannounced descriptors rang the doorbell %0d times",
            8,
            env.sw.full_kicks - kicks_before
            ));
    fail_if(env.sw.kicked != 16'(first + 8), $sformatf(
            "post() into a full ring announced descriptors up to %0d, expected %0d",
            env.sw.kicked,
            16'(first + 8)
            ));

    env.sw.kick();
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    env.sw.expect_reg(RegDringCons, 9);
    env.sw.expect_reg(RegCringProd, 9);
  endtask

  // legal jobs at the start and on both sides of the wrap
  function bit legal_turn(int unsigned n);
    if (n < 2) return 1;
    return n + 12 >= IndexRange && n < IndexRange + 12 && n % 4 == 1;
  endfunction

  // Every record goes through run_jobs, so the scoreboard sees record numbers past 65,535.
  task run_past_wrap();
    ppl_tb_job jobs[$];
    ppl_tb_job legal[$];
    logic [LiteAddrWidth-1:0] regs[4] = '{RegDringProd, RegDringCons, RegCringProd, RegCringCons};
    longint unsigned started;
    env.setup_rings(10, 10);
    env.sw.enable();
    env.sw.cons_batch = 64;

    for (int unsigned n = 0; n < WrapJobs; n++) begin
      if (legal_turn(n)) begin
        ppl_tb_job job = env.gen.legal_size(ppl_tb_sizes::make(2, 1), env.rng.chance(50));
        jobs.push_back(job);
        legal.push_back(job);
      end else begin
        jobs.push_back(rejected_copy());
      end
    end

    started = env.vif.cycle;
    env.sw.run_jobs(jobs, 256);
    env.sw.wait_idle();

    fail_if(env.sb.records_checked != WrapJobs, $sformatf(
            "%0d records checked after %0d descriptors", env.sb.records_checked, WrapJobs));
    foreach (regs[k]) env.sw.expect_reg(regs[k], 32'(16'(WrapJobs)));
    expect_success(legal);
    $display("driver_indices: %0d descriptors with %0d legal jobs through run_jobs in %0d cycles",
             WrapJobs, legal.size(), env.vif.cycle - started);
  endtask

  task body();
    post_after_collect();
    post_into_full_ring();
    run_past_wrap();
    env.sw.disable_engine();
  endtask
endclass
