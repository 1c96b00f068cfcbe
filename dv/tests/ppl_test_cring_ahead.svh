class ppl_test_cring_ahead extends ppl_tb_test;
  localparam int unsigned ResponseDelay = 200;
  localparam int unsigned StartCycles = 100;

  longint unsigned record_aws[$];
  int unsigned early_writes;
  int unsigned pending_at_check;

  function new(ppl_tb_env env);
    super.new("cring_ahead", env);
  endfunction

  // record AWs by first presentation, numbered from the last ring setup
  task watch_records();
    bit held = 0;
    forever begin
      @(negedge env.vif.clk);
      if (!env.vif.rst_n) begin
        held = 0;
        continue;
      end
      if (env.vif.axi_req.aw_valid && !held && env.sw.in_cring(env.vif.axi_req.aw.addr))
        record_aws.push_back(env.vif.cycle);
      held = env.vif.axi_req.aw_valid && !env.vif.axi_rsp.aw_ready;
    end
  endtask

  task setup(int unsigned cring_log2, int unsigned delay);
    env.setup_rings(4, cring_log2);
    record_aws.delete();
    env.mem.b_delay_min = delay;
    env.mem.b_delay_max = delay;
    env.sw.enable();
  endtask

  task write_cons(bit [15:0] value);
    env.sb.cring_cons = value;
    env.lite.write_ok(RegCringCons, 32'(value));
    env.sw.cons_written = value;
  endtask

  // Software finds a ring's worth of records by phase before their responses return and
  // frees them all. The next ring's worth must start at once, into slots whose records
  // still wait for their responses, and one more must wait for the next CRING_CONS.
  task directed(int unsigned cring_log2);
    ppl_tb_job none[$];
    int unsigned slots = 1 << cring_log2;
    logic [31:0] producer;
    longint unsigned written;

    setup(cring_log2, ResponseDelay);
    env.sw.cons_batch = 1000;
    for (int unsigned k = 0; k < 2 * slots + 1; k++) env.sw.post(env.gen.rejected("mode"));
    env.sw.kick();
    for (int unsigned polls = 0; polls < 4000 && env.sw.consumed < slots; polls++) begin
      if (env.sw.new_record()) env.sw.consume(0);
      else env.cycles(1);
    end
    fail_if(env.sw.consumed != slots, $sformatf(
            "%0d of %0d records found by phase", env.sw.consumed, slots));

    env.sw.read_reg(RegCringProd, producer);
    if (producer >= slots) begin
      ppl_tb_log::error($sformatf(
                        "CRING_PROD %0d, the record responses returned before the test could free the ring",
                        producer
                        ));
      return;
    end
    write_cons(16'(slots));
    written = env.vif.cycle;
    env.sw.expect_reg(RegCringCons, slots);
    for (int unsigned wait_cycles = 0; wait_cycles < StartCycles; wait_cycles++) begin
      if (record_aws.size() >= 2 * slots) break;
      env.cycles(1);
    end
    fail_if(record_aws.size() < 2 * slots, $sformatf(
            "CRING_CONS %0d written ahead of CRING_PROD %0d, %0d records presented after %0d cycles, expected %0d",
            slots,
            producer,
            record_aws.size(),
            env.vif.cycle - written,
            2 * slots
            ));
    if (!env.sb.ring_jobs[0].record_acked) pending_at_check++;
    $display(
        "cring_ahead: ring of %0d, CRING_CONS %0d ahead of CRING_PROD %0d, next records presented %0d cycles later",
        slots, slots, producer,
        (record_aws.size() >= 2 * slots) ? record_aws[2*slots-1] - written : 0);

    env.cycles(ResponseDelay + 100);
    fail_if(record_aws.size() != 2 * slots, $sformatf(
            "%0d records presented with CRING_CONS %0d on a ring of %0d",
            record_aws.size(),
            slots,
            slots
            ));
    env.sw.expect_reg(RegCringProd, 2 * slots);

    env.sw.cons_batch = 1;
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    env.sw.expect_reg(RegCringProd, 2 * slots + 1);
    env.sw.expect_reg(RegCringCons, 2 * slots + 1);
  endtask

  // software that frees by phase keeps CRING_CONS ahead of CRING_PROD on slow responses
  task by_phase(int unsigned cring_log2, int unsigned delay);
    ppl_tb_job jobs[$];
    int unsigned slots = 1 << cring_log2;
    int unsigned early = 0;
    setup(cring_log2, delay);
    env.sw.find = FindByPhase;
    env.sw.producer_poll = 1000;
    env.sw.cons_batch = 1;
    for (int unsigned k = 0; k < 24; k++) begin
      if (env.rng.chance(25)) jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(2, 1), 0));
      else jobs.push_back(env.gen.rejected("mode"));
    end
    env.sw.run_jobs(jobs, 8);
    env.sw.wait_idle();
    fail_if(record_aws.size() != jobs.size(), $sformatf(
            "%0d record writes for %0d jobs", record_aws.size(), jobs.size()));
    for (int unsigned c = slots; c < record_aws.size(); c++)
      if (record_aws[c] < jobs[c-slots].record_b_cycle) early++;
    $display(
        "cring_ahead: ring of %0d, %0d-cycle responses, %0d of %0d records written over a record still waiting for its response",
        slots, delay, early, jobs.size() - slots);
    early_writes += early;
    env.sw.expect_reg(RegCringProd, jobs.size());
  endtask

  task body();
    fork
      watch_records();
    join_none
    directed(1);
    directed(2);
    directed(1);
    by_phase(1, 60);
    by_phase(2, 80);
    env.mem.b_delay_min = 0;
    env.mem.b_delay_max = 0;
    fail_if(early_writes == 0, "no record was written over one still waiting for its response");
    fail_if(pending_at_check == 0,
            "every earlier record response returned before the next records were checked");
  endtask
endclass
