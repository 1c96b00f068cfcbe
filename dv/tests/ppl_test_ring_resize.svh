class ppl_test_ring_resize extends ppl_tb_test;
  ppl_tb_job all_jobs[$];

  function new(ppl_tb_env env);
    super.new("ring_resize", env);
  endfunction

  function longint unsigned new_dring_base();
    return 40'h71_0000_0000 + 32 * longint'(env.rng.range(0, 1 << 20));
  endfunction

  function longint unsigned new_cring_base();
    return 40'h7E_0000_0000 + 16 * longint'(env.rng.range(0, 1 << 20));
  endfunction

  function ppl_tb_job reader_of(ppl_tb_job writer);
    bit inverse = env.rng.chance(50);
    int unsigned dst_stride = env.gen.random_stride();
    ppl_tb_job job = env.gen.legal_size(
        writer.exponents(), inverse, "gauss", 0, writer.desc.dst_stride, dst_stride
    );
    job.desc.src_addr = writer.desc.dst_addr;
    job.desc.fence = 1;
    job.stimulus = "output of the job before";
    return job;
  endfunction

  // small jobs with random fences, some of which read the output of the job before
  function void make_batch(int unsigned count, ref ppl_tb_job jobs[$]);
    jobs.delete();
    for (int unsigned k = 0; k < count; k++) begin
      if (k > 0 && env.rng.chance(30)) jobs.push_back(reader_of(jobs[k-1]));
      else if (env.rng.chance(30)) jobs.push_back(env.gen.strided(env.gen.random_size(512), k[0]));
      else jobs.push_back(env.gen.small_legal());
      if (env.rng.chance(40)) jobs[k].desc.fence = 1;
    end
    foreach (jobs[k]) all_jobs.push_back(jobs[k]);
  endfunction

  task quiesce();
    env.sw.disable_engine();
    env.sw.wait_idle();
  endtask

  // Only DRING_SIZE and the descriptor base are written, so the completion ring keeps its
  // index and the testbench keeps counting records where it stopped.
  task resize_dring(longint unsigned base, int unsigned log2);
    logic [31:0] cring_prod;
    logic [31:0] cring_cons;
    quiesce();
    env.sw.read_reg(RegCringProd, cring_prod);
    env.sw.read_reg(RegCringCons, cring_cons);
    env.lite.write_ok(RegDringBaseLo, 32'(base));
    env.lite.write_ok(RegDringBaseHi, 32'(base >> 32));
    env.lite.write_ok(RegDringSize, log2);

    env.sw.expect_reg(RegDringBaseLo, 32'(base) & 32'hFFFF_FFE0);
    env.sw.expect_reg(RegDringBaseHi, 32'(base >> 32) & 32'hFF);
    env.sw.expect_reg(RegDringSize, log2);
    env.sw.expect_reg(RegDringProd, 0);
    env.sw.expect_reg(RegDringCons, 0);
    env.sw.expect_reg(RegCringProd, cring_prod);
    env.sw.expect_reg(RegCringCons, cring_cons);

    env.sw.dring_base = base;
    env.sw.dring_log2 = log2;
    env.sw.restart_dring();
    env.sb.dring_base = base;
    env.sb.dring_log2 = log2;
    env.sb.slot_owner.delete();
    env.sb.posted_limit  = 0;
    env.sb.fetched_count = 0;
  endtask

  // Only CRING_SIZE and the completion base are written. Records restart at slot 0 while
  // the descriptor ring keeps its indices.
  task resize_cring(longint unsigned base, int unsigned log2);
    logic [31:0] dring_prod;
    logic [31:0] dring_cons;
    quiesce();
    env.sw.read_reg(RegDringProd, dring_prod);
    env.sw.read_reg(RegDringCons, dring_cons);
    fail_if(dring_cons[15:0] != env.sw.prod, $sformatf(
            "DRING_CONS %0d on an idle engine with DRING_PROD %0d", dring_cons[15:0], env.sw.prod));
    env.mem.fill(base, 4 << log2, 0);
    env.lite.write_ok(RegCringBaseLo, 32'(base));
    env.lite.write_ok(RegCringBaseHi, 32'(base >> 32));
    env.lite.write_ok(RegCringSize, log2);

    env.sw.expect_reg(RegCringBaseLo, 32'(base) & 32'hFFFF_FFF0);
    env.sw.expect_reg(RegCringBaseHi, 32'(base >> 32) & 32'hFF);
    env.sw.expect_reg(RegCringSize, log2);
    env.sw.expect_reg(RegCringProd, 0);
    env.sw.expect_reg(RegCringCons, 0);
    env.sw.expect_reg(RegDringProd, dring_prod);
    env.sw.expect_reg(RegDringCons, dring_cons);

    env.sw.cring_base = base;
    env.sw.cring_log2 = log2;
    env.sw.restart_cring();
    env.sb.clear_rings(env.sw.dring_base, env.sw.dring_log2, base, log2);
    env.sb.posted_limit  = env.sw.prod;
    env.sb.fetched_count = env.sw.prod;
  endtask

  // After a resize of one ring the driver's record count and producer index no longer
  // share an origin, so these jobs are posted together and their records collected here.
  task run_partial(ppl_tb_job jobs[$]);
    int unsigned found = 0;
    int unsigned quiet = 0;
    fail_if(jobs.size() > env.sw.ring_size(), "batch larger than the descriptor ring");
    foreach (jobs[k]) env.sw.post(jobs[k]);
    env.sw.kick();
    while (found < jobs.size()) begin
      if (env.sw.new_record()) begin
        env.sw.consume(0);
        found++;
        quiet = 0;
      end else begin
        env.cycles(8);
        quiet += 8;
        if (quiet > env.sw.wait_limit) begin
          ppl_tb_log::error($sformatf(
                            "no record for %0d cycles, %0d of %0d found after a ring resize",
                            quiet,
                            found,
                            jobs.size()
                            ));
          return;
        end
      end
    end
    if (env.sw.consumed != env.sw.cons_written) env.sw.free_records();
  endtask

  // first read of a single job on an idle engine, counted from the doorbell
  task probe(bit fence, bit partial, output longint unsigned delay);
    ppl_tb_job jobs[$];
    env.mem.set_performance();
    env.mem.latency_min = 20;
    env.mem.latency_max = 20;
    jobs.push_back(env.gen.legal(9, env.rng.chance(50), "gauss"));
    jobs[0].desc.fence = fence;
    all_jobs.push_back(jobs[0]);
    if (partial) run_partial(jobs);
    else env.sw.run_jobs(jobs);
    env.sw.wait_idle();
    delay = jobs[0].first_ar_cycle - env.sw.kick_cycle;
  endtask

  task check_fence_delay(string after, bit partial);
    longint unsigned fenced_delay;
    longint unsigned plain_delay;
    probe(1, partial, fenced_delay);
    probe(0, partial, plain_delay);
    $display(
        "ring_resize: after %s, first input read %0d cycles after the doorbell fenced, %0d unfenced",
        after, fenced_delay, plain_delay);
    fail_if(fenced_delay > plain_delay, $sformatf(
            "fenced job after %s waited %0d cycles, an unfenced one %0d",
            after,
            fenced_delay,
            plain_delay
            ));
  endtask

  // ring writes are ignored while ENABLE is set or the engine is not idle
  task check_ignored_writes();
    ppl_tb_job jobs[$];
    logic [31:0] status;
    logic [31:0] ring[4];
    logic [LiteAddrWidth-1:0] regs[4] = '{
        RegDringBaseLo,
        RegDringSize,
        RegCringBaseLo,
        RegCringSize
    };
    int unsigned illegal[3] = '{0, 13, 15};

    foreach (regs[k]) env.sw.read_reg(regs[k], ring[k]);
    jobs.push_back(env.gen.legal(12, env.rng.chance(50), "gauss"));
    all_jobs.push_back(jobs[0]);
    env.sw.post(jobs[0]);
    env.sw.kick();
    env.lite.write_ok(RegDringSize, ring[1] == 1 ? 2 : 1);
    env.lite.write_ok(RegCringSize, ring[3] == 1 ? 2 : 1);
    env.lite.write_ok(RegDringBaseLo, ring[0] ^ 32'h0000_1000);
    env.lite.write_ok(RegCringBaseLo, ring[2] ^ 32'h0000_1000);
    foreach (regs[k]) env.sw.expect_reg(regs[k], ring[k]);
    env.sw.expect_reg(RegDringProd, 32'(env.sw.prod));

    // disabled in mid-job, so IDLE is still clear
    for (int unsigned polls = 0; !jobs[0].load_started && polls < 2000; polls++) env.cycles(4);
    env.sw.disable_engine();
    env.lite.write_ok(RegDringSize, ring[1] == 1 ? 2 : 1);
    env.lite.write_ok(RegCringSize, ring[3] == 1 ? 2 : 1);
    env.lite.write_ok(RegDringBaseLo, ring[0] ^ 32'h0000_1000);
    env.lite.write_ok(RegCringBaseLo, ring[2] ^ 32'h0000_1000);
    env.sw.read_reg(RegStatus, status);
    fail_if(status[1] || !jobs[0].load_started, $sformatf(
            "engine not busy when the ring registers were written (STATUS 0x%0h)", status));
    foreach (regs[k]) env.sw.expect_reg(regs[k], ring[k]);
    env.sw.expect_reg(RegDringProd, 32'(env.sw.prod));

    // the fetched job still completes with ENABLE clear
    jobs.delete();
    env.sw.run_jobs(jobs);
    env.sw.wait_idle();

    // LOG2 outside 1 to 12 is ignored and clears nothing
    foreach (regs[k]) env.sw.read_reg(regs[k], ring[k]);
    foreach (illegal[k]) begin
      env.lite.write_ok(RegDringSize, illegal[k]);
      env.lite.write_ok(RegCringSize, illegal[k]);
    end
    foreach (regs[k]) env.sw.expect_reg(regs[k], ring[k]);
    env.sw.expect_reg(RegDringProd, 32'(env.sw.prod));
    env.sw.expect_reg(RegDringCons, 32'(env.sw.prod));
    env.sw.expect_reg(RegCringProd, 32'(env.sw.consumed));
    env.sw.expect_reg(RegCringCons, 32'(env.sw.consumed));
    env.sw.enable();
  endtask

  task run_batch(int unsigned count, bit partial);
    ppl_tb_job jobs[$];
    env.mem.set_random(env.rng);
    make_batch(count, jobs);
    if (partial) run_partial(jobs);
    else env.sw.run_jobs(jobs, env.rng.range(1, 4));
  endtask

  task body();
    env.setup_rings(3, 2);
    env.sw.enable();
    run_batch(10, 0);
    check_ignored_writes();
    run_batch(4, 0);

    // both rings, smaller descriptor ring
    quiesce();
    env.sw.setup(new_dring_base(), 1, new_cring_base(), 3);
    env.sw.enable();
    check_fence_delay("a resize of both rings", 0);
    run_batch(12, 0);

    // descriptor ring alone, larger, records keep counting
    resize_dring(new_dring_base(), 4);
    env.sw.enable();
    check_fence_delay("a resize of the descriptor ring", 1);
    run_batch(14, 1);

    // the same size written again still clears the indices
    resize_dring(env.sw.dring_base, 4);
    env.sw.enable();
    check_fence_delay("a rewrite of DRING_SIZE", 1);
    run_batch(9, 1);

    // completion ring alone, two entries, descriptors keep their indices
    resize_cring(new_cring_base(), 1);
    env.sw.enable();
    check_fence_delay("a resize of the completion ring", 1);
    run_batch(7, 1);

    // back to large rings
    quiesce();
    env.sw.setup(new_dring_base(), 12, new_cring_base(), 12);
    env.sw.enable();
    check_fence_delay("a resize to 4,096 entries", 0);
    run_batch(6, 0);

    expect_success(all_jobs);
  endtask
endclass
