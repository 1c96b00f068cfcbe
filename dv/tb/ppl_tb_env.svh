class ppl_tb_env;
  virtual ppl_tb_if vif;
  longint unsigned seed;
  ppl_tb_rand rng;
  ppl_tb_mem mem;
  ppl_tb_lite lite;
  ppl_tb_scoreboard sb;
  ppl_tb_sw sw;
  ppl_tb_alloc alloc;
  ppl_tb_gen gen;
  longint unsigned dring_base;
  longint unsigned cring_base;
  longint unsigned release_cycle;

  function new(virtual ppl_tb_if vif, longint unsigned seed);
    this.vif  = vif;
    this.seed = seed;
    void'($value$plusargs("ERROR_LINES=%d", ppl_tb_log::print_limit));
    process::self().srandom(int'(seed));
    rng = new(seed);
    sb = new(seed);
    mem = new(vif, rng.next());
    lite = new(vif, rng.spawn());
    sw = new(vif, lite, mem, sb);
    alloc = new(40'h00_4000_0000 + 40'h100_0000 * rng.range(0, 255), 40'h50_0000_0000);
    gen = new(rng.next(), mem, alloc);
    mem.sb = sb;
    sb.mem = mem;
    // rings above 4 GiB so the HI registers matter
    dring_base = 40'h5A_0000_0000 + 32 * longint'(rng.range(0, 1 << 20));
    cring_base = 40'h6C_0000_0000 + 16 * longint'(rng.range(0, 1 << 20));
  endfunction

  // reset needs a falling edge at power-up, or flops that start random stay so until a clock
  task start();
    vif.rst_n = 1;
    vif.lite_req_drive = '0;
    vif.axi_rsp_drive = '0;
    #(ResetAssertSkew);
    vif.rst_n = 0;
    fork
      mem.run();
      lite.run();
      watch_aw();
    join_none
    reset(8);
  endtask

  // cycle in which the AW in flight first appeared, counted like the commit that takes it
  task watch_aw();
    bit waiting = 0;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        waiting = 0;
        continue;
      end
      if (vif.axi_req.aw_valid && !waiting) sb.aw_presented = vif.cycle + 1;
      waiting = vif.axi_req.aw_valid && !vif.axi_rsp.aw_ready;
    end
  endtask

  // a fault aimed at this job and the present rings, to be drawn by the test
  function ppl_tb_fault fault_on(ppl_tb_job job);
    ppl_tb_fault fault = new();
    fault.srandom(int'(rng.next()));
    fault.job = job;
    if (job != null) fault.points = job.span_size();
    fault.dring_base  = dring_base;
    fault.dring_slots = 1 << sw.dring_log2;
    fault.cring_base  = cring_base;
    fault.cring_slots = 1 << sw.cring_log2;
    return fault;
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  // assertion off the clock edge, release just after an edge
  task assert_reset();
    @(posedge vif.clk);
    #(ResetAssertSkew);
    vif.rst_n = 0;
  endtask

  task release_reset();
    @(posedge vif.clk);
    #(ResetReleaseSkew);
    vif.rst_n = 1;
    release_cycle = vif.cycle + 1;
  endtask

  task reset(int unsigned length);
    assert_reset();
    cycles(length);
    release_reset();
  endtask

  task setup_rings(int unsigned dring_log2, int unsigned cring_log2);
    sw.setup(dring_base, dring_log2, cring_base, cring_log2);
  endtask

  function string summary();
    string line;
    line = $sformatf(
        "%0d jobs and %0d samples checked, %0d bursts read, %0d written,",
        sb.jobs_checked,
        sb.samples_checked,
        mem.reads_issued,
        mem.writes_issued
    );
    line = {
      line,
      $sformatf(
          " %0d R and %0d B errors sent, %0d records failed,",
          mem.read_errors_sent,
          mem.write_errors_sent,
          sw.records_failed
      )
    };
    line = {
      line,
      $sformatf(
          " at most %0d reads and %0d writes outstanding", mem.max_reads_seen, mem.max_writes_seen
      )
    };
    return line;
  endfunction
endclass

virtual class ppl_tb_test;
  string name;
  ppl_tb_env env;
  longint unsigned cycle_limit = 1_000_000;

  ppl_tb_job template;
  int unsigned copies_made;

  // irq_o edges by falling-edge cycle
  longint unsigned irq_rises[$];
  longint unsigned irq_falls[$];

  function new(string name, ppl_tb_env env);
    this.name = name;
    this.env  = env;
  endfunction

  pure virtual task body();

  // Copies of one 12-point descriptor, each broken in one of three ways, because a
  // randomize() call per descriptor would cost more than the simulation.
  function ppl_tb_job rejected_copy();
    ppl_tb_job job = new();
    if (template == null) template = env.gen.legal_size(ppl_tb_sizes::make(2, 1), 0);
    job.desc = template.desc;
    job.stimulus = template.stimulus;
    job.desc.tag = 16'(copies_made * 40503 + 1);
    case (copies_made % 3)
      0: job.desc.mode = ModeReserved;
      1: job.desc.src_stride = 0;
      default: job.desc.p2 = 1;
    endcase
    copies_made++;
    return job;
  endfunction

  task watch_irq();
    bit level = 0;
    forever begin
      @(negedge env.vif.clk);
      if ((env.vif.irq === 1'b1) != level) begin
        level = !level;
        if (level) irq_rises.push_back(env.vif.cycle);
        else irq_falls.push_back(env.vif.cycle);
      end
    end
  endtask

  function longint unsigned edge_after(longint unsigned edges[$], longint unsigned from);
    foreach (edges[k]) if (edges[k] >= from) return edges[k];
    return 0;
  endfunction

  // record B cycle
  task record_due(ppl_tb_job job, output longint unsigned due);
    longint unsigned slot = env.sw.slot_addr(16'(job.number));
    due = 0;
    for (int unsigned polls = 0; polls < 100000; polls++) begin
      @(negedge env.vif.clk);
      foreach (env.mem.responses[k]) begin
        if (env.mem.responses[k].addr == slot) begin
          due = env.mem.responses[k].due;
          return;
        end
      end
    end
    ppl_tb_log::error($sformatf("%s: record never written", job.describe()));
  endtask

  function void fail_if(bit condition, string message);
    if (condition) ppl_tb_log::error(message);
  endfunction

  // Checked on top of the scoreboard, which would accept a job that the engine and the
  // reference model both reject.
  function void expect_success(ppl_tb_job jobs[$]);
    foreach (jobs[k]) begin
      ppl_cpl_t record = jobs[k].record_bits;
      if (!jobs[k].completed) ppl_tb_log::error($sformatf("%s: no record", jobs[k].describe()));
      else if (record.error != ErrNone || jobs[k].expected.size() != jobs[k].span_size())
        ppl_tb_log::error($sformatf(
                          "%s: ended with code %0d and %0d predicted samples",
                          jobs[k].describe(),
                          int'(record.error),
                          jobs[k].expected.size()
                          ));
    end
  endfunction

  task run();
    longint unsigned started;
    env.start();
    started = env.vif.cycle;
    fork
      begin
        env.cycles(int'(cycle_limit));
        $display("%s: FAIL watchdog, no end after %0d cycles (%s)", name, cycle_limit,
                 (ppl_tb_log::errors > 0) ? ppl_tb_log::first : "no earlier error");
        $finish;
      end
    join_none
    body();
    env.sw.wait_idle();
    if (env.sb.outstanding_jobs() != 0)
      ppl_tb_log::error($sformatf("%0d jobs never completed", env.sb.outstanding_jobs()));
    $display("%s: %s, %0d cycles", name, env.summary(), env.vif.cycle - started);
    if (ppl_tb_log::errors == 0) $display("%s: PASS", name);
    else $display("%s: FAIL %s", name, ppl_tb_log::first);
  endtask
endclass
