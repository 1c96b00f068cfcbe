class ppl_test_ring_indices extends ppl_tb_test;
  localparam int unsigned SettleCycles = 3000;

  // A register write commits at the edge at which its BVALID rises. From a DRING_PROD
  // commit the first fetch decision is three edges on and its AR two more, and from a
  // CRING_CONS commit the record start is one edge on and its AW two more.
  localparam int unsigned FetchLatency = 5;
  localparam int unsigned RecordLatency = 3;

  // first presentations by falling-edge cycle
  longint unsigned fetch_cycles[$];
  longint unsigned fetch_addrs[$];
  int unsigned fetch_lens[$];
  longint unsigned record_cycles[$];
  longint unsigned lite_b_cycles[$];

  int unsigned doorbells_checked;
  longint unsigned closest_fetch = '1;
  longint unsigned closest_record = '1;
  int unsigned stops[int unsigned];
  int unsigned stops_fetched[int unsigned];

  function new(ppl_tb_env env);
    super.new("ring_indices", env);
  endfunction

  task watch_bus();
    bit ar_held = 0;
    bit aw_held = 0;
    bit b_held = 0;
    forever begin
      @(negedge env.vif.clk);
      if (!env.vif.rst_n) begin
        ar_held = 0;
        aw_held = 0;
        b_held  = 0;
        continue;
      end
      if (env.vif.axi_req.ar_valid && !ar_held && env.sw.in_dring(env.vif.axi_req.ar.addr)) begin
        fetch_cycles.push_back(env.vif.cycle);
        fetch_addrs.push_back(env.vif.axi_req.ar.addr);
        fetch_lens.push_back(env.vif.axi_req.ar.len);
      end
      if (env.vif.axi_req.aw_valid && !aw_held && env.sw.in_cring(env.vif.axi_req.aw.addr))
        record_cycles.push_back(env.vif.cycle);
      if (env.vif.lite_rsp.b_valid && !b_held) lite_b_cycles.push_back(env.vif.cycle);
      ar_held = env.vif.axi_req.ar_valid && !env.vif.axi_rsp.ar_ready;
      aw_held = env.vif.axi_req.aw_valid && !env.vif.axi_rsp.aw_ready;
      b_held  = env.vif.lite_rsp.b_valid && !env.vif.lite_req.b_ready;
    end
  endtask

  function ppl_tb_job next_job();
    if (env.rng.chance(40)) return env.gen.rejected("mode");
    if (env.rng.chance(30)) return env.gen.small_legal();
    return env.gen.legal_size(ppl_tb_sizes::make(2, 1), env.rng.chance(50));
  endfunction

  // cycle in which the BVALID of a register write rose
  function longint unsigned b_rise(ppl_tb_lite_txn txn);
    longint unsigned rise = 0;
    foreach (lite_b_cycles[k]) if (lite_b_cycles[k] < txn.done_cycle) rise = lite_b_cycles[k];
    return rise;
  endfunction

  // No fetch of a slot that a doorbell posts can be presented before FetchLatency edges
  // after its BVALID rises, and on an idle engine the fetch comes exactly then.
  task doorbell(bit idle);
    ppl_tb_lite_txn txn = new();
    bit [15:0] first = env.sw.kicked;
    int unsigned count = 16'(env.sw.prod - env.sw.kicked);
    int unsigned slots = 1 << env.sw.dring_log2;
    int unsigned fetches_before = fetch_cycles.size();
    longint unsigned response = 0;
    longint unsigned fetch = 0;

    env.sb.posted_limit = env.sw.prod;
    txn.write = 1;
    txn.addr = RegDringProd;
    txn.data = 32'(env.sw.prod);
    env.lite.submit(txn);
    fail_if(txn.resp != RespOkay, "DRING_PROD write failed");
    env.sw.kick_cycle = txn.accept_cycle;
    env.sw.kicked = env.sw.prod;
    response = b_rise(txn);

    for (int unsigned polls = 0; polls < 20000 && fetch == 0; polls++) begin
      for (int unsigned f = fetches_before; f < fetch_cycles.size() && fetch == 0; f++) begin
        int unsigned low = int'((fetch_addrs[f] - env.sw.dring_base) >> 5);
        int unsigned high = low + (fetch_lens[f] + 1) / 2;
        for (int unsigned n = 0; n < count; n++) begin
          int unsigned slot = (first + n) % slots;
          if (slot >= low && slot < high) fetch = fetch_cycles[f];
        end
      end
      if (fetch == 0) env.cycles(1);
    end
    if (response == 0) begin
      ppl_tb_log::error("no B seen for the DRING_PROD write");
      return;
    end
    if (fetch == 0) begin
      ppl_tb_log::error(
          $sformatf("no fetch of descriptors %0d to %0d after the doorbell", first, env.sw.prod - 1
          ));
      return;
    end
    fail_if(fetch < response + 2, $sformatf(
            "descriptor %0d fetched in cycle %0d, the DRING_PROD write's B was first presented in cycle %0d",
            first,
            fetch,
            response
            ));
    if (idle)
      fail_if(fetch != response + FetchLatency, $sformatf(
              "descriptor %0d fetched %0d edges after the DRING_PROD write's BVALID rose on an idle engine, expected %0d",
              first,
              longint'(fetch) - longint'(response),
              FetchLatency
              ));
    else
      fail_if(fetch < response + FetchLatency, $sformatf(
              "descriptor %0d fetched %0d edges after the DRING_PROD write's BVALID rose, expected at least %0d",
              first,
              longint'(fetch) - longint'(response),
              FetchLatency
              ));
    if (fetch - response < closest_fetch) closest_fetch = fetch - response;
    doorbells_checked++;
  endtask

  // doorbells while idle and busy
  task doorbells();
    ppl_tb_job none[$];
    env.setup_rings(4, 3);
    env.sw.enable();
    for (int unsigned round = 0; round < 12; round++) begin
      env.lite.max_delay = env.rng.range(0, 3);
      for (int unsigned batch = 0; batch < 1 + round % 3; batch++) begin
        int unsigned count = env.rng.range(1, 2);
        for (int unsigned k = 0; k < count; k++) env.sw.post(next_job());
        doorbell(batch == 0);
      end
      env.sw.run_jobs(none);
      env.sw.wait_idle();
    end
    $display("ring_indices: %0d doorbells, earliest fetch %0d cycles after the B",
             doorbells_checked, closest_fetch);
    env.lite.max_delay = 3;
  endtask

  // A doorbell followed at once by a write that clears ENABLE. The doorbell reaches the
  // fetch decisions three edges after its commit and the commit of the ENABLE clear is the
  // last edge that decides a fetch, so with the two commits three edges apart exactly one
  // edge may decide a fetch, and an idle engine must take it. A close stop presents its AW
  // and W while the doorbell waits for its B, and the doorbell's BREADY delay then sets the
  // gap.
  task stop_after_doorbell(bit close, int unsigned ready_delay);
    ppl_tb_job none[$];
    ppl_tb_lite_txn kick = new();
    ppl_tb_lite_txn stop = new();
    bit [15:0] first = env.sw.kicked;
    int unsigned count = env.rng.range(1, 3);
    int unsigned slots = 1 << env.sw.dring_log2;
    int unsigned to_end = slots - first % slots;
    int unsigned fetches_before = fetch_cycles.size();
    longint unsigned kick_response = 0;
    longint unsigned stop_response = 0;
    longint unsigned gap;
    longint unsigned fetch = 0;
    bit fetched = 0;
    logic [31:0] consumed;
    logic [31:0] produced;

    if (to_end > count) to_end = count;
    env.sw.read_dring_cons();
    for (int unsigned k = 0; k < count; k++) env.sw.post(next_job());
    fail_if(env.sw.kicked != first, "descriptors posted ahead of the doorbell were kicked");
    env.sb.posted_limit = env.sw.prod;
    kick.write = 1;
    kick.addr = RegDringProd;
    kick.data = 32'(env.sw.prod);
    kick.preset = 1;
    kick.ready_delay = close ? ready_delay : 0;
    stop.write = 1;
    stop.addr = RegCtrl;
    stop.data = 0;
    stop.eager = close;
    stop.early = close;
    env.lite.post(kick);
    env.lite.post(stop);
    while (!kick.done || !stop.done) env.cycles(1);
    fail_if(kick.resp != RespOkay || stop.resp != RespOkay, "DRING_PROD or CTRL write failed");
    env.sw.kicked = env.sw.prod;
    env.sw.kick_cycle = kick.accept_cycle;
    kick_response = b_rise(kick);
    stop_response = b_rise(stop);
    env.cycles(200);
    env.sw.wait_idle();

    for (int unsigned f = fetches_before; f < fetch_cycles.size(); f++) begin
      int unsigned low = int'((fetch_addrs[f] - env.sw.dring_base) >> 5);
      int unsigned high = low + (fetch_lens[f] + 1) / 2;
      for (int unsigned n = 0; n < count; n++) begin
        if ((first + n) % slots >= low && (first + n) % slots < high) begin
          if (!fetched) fetch = fetch_cycles[f];
          fetched = 1;
        end
      end
    end
    gap = stop_response - kick_response;
    stops[int'(gap)] = stops.exists(int'(gap)) ? stops[int'(gap)] + 1 : 1;
    if (fetched)
      stops_fetched[int'(gap)] = stops_fetched.exists(int'(gap)) ? stops_fetched[int'(gap)] + 1 : 1;
    env.sw.read_reg(RegDringCons, consumed);

    // The new DRING_PROD is used from three edges after its commit and no fetch is decided
    // after the commit of the ENABLE clear, so a gap under three leaves no edge to fetch in.
    fail_if(gap < 3 && fetched, $sformatf(
            "descriptors %0d to %0d fetched with ENABLE cleared %0d cycles after the doorbell",
            first,
            env.sw.prod - 1,
            gap
            ));
    fail_if(gap == 3 && (!fetched || 16'(consumed[15:0] - first) < to_end), $sformatf(
            "DRING_CONS %0d with ENABLE cleared 3 cycles after the doorbell for descriptors %0d to %0d",
            consumed[15:0],
            first,
            env.sw.prod - 1
            ));
    fail_if(fetched && fetch != kick_response + FetchLatency, $sformatf(
            "descriptor %0d fetched %0d edges after the DRING_PROD write's BVALID rose on an idle engine, expected %0d",
            first,
            longint'(fetch) - longint'(kick_response),
            FetchLatency
            ));
    fail_if(16'(consumed[15:0] - first) > count, $sformatf(
            "DRING_CONS %0d after the doorbell for descriptors %0d to %0d",
            consumed[15:0],
            first,
            env.sw.prod - 1
            ));
    if (to_end < count)
      $display(
          "ring_indices: doorbell for descriptors %0d to %0d across the ring end, ENABLE cleared %0d cycles after its B, %0d fetched",
          first,
          env.sw.prod - 1,
          gap,
          16'(consumed[15:0] - first)
      );
    env.sw.read_reg(RegCringProd, produced);
    fail_if(produced[15:0] != consumed[15:0], $sformatf(
            "CRING_PROD %0d on an idle engine with DRING_CONS %0d", produced[15:0], consumed[15:0]
            ));

    env.sw.enable();
    env.sw.run_jobs(none);
    env.sw.wait_idle();
  endtask

  // Two B's never share a cycle, and the slave takes the next AW and W only after the B
  // handshake of the write before, so the closest stop comes two cycles after the doorbell.
  task stops_after_doorbells();
    string line = "ring_indices: ENABLE cleared this many cycles after the doorbell's B:";
    int unsigned planned[2] = '{2, 3};
    env.setup_rings(4, 3);
    env.sw.enable();
    env.lite.max_delay = 2;
    for (int unsigned round = 0; round < 25; round++)
      stop_after_doorbell(round % 5 != 4, round % 5);
    env.lite.max_delay = 3;
    foreach (stops[gap])
      line = {
        line,
        $sformatf(
            " %0d (%0d runs, %0d fetched)",
            gap,
            stops[gap],
            stops_fetched.exists(
                gap
            ) ? stops_fetched[gap] : 0
        )
      };
    $display("%s", line);
    foreach (planned[k])
      fail_if(!stops.exists(planned[k]), $sformatf(
              "ENABLE never cleared %0d cycles after a doorbell's B", planned[k]));
  endtask

  // CRING_CONS on a full ring
  task free(bit [15:0] value, int unsigned records, string where);
    ppl_tb_lite_txn txn = new();
    int unsigned first = env.sb.next_record;
    int unsigned seen = record_cycles.size();
    longint unsigned response = 0;
    logic [31:0] produced;

    env.sb.cring_cons = value;
    txn.write = 1;
    txn.addr = RegCringCons;
    txn.data = 32'(value);
    txn.eager = env.rng.chance(50);
    env.lite.submit(txn);
    fail_if(txn.resp != RespOkay, "CRING_CONS write failed");
    response = b_rise(txn);
    fail_if(response == 0, "no B seen for the CRING_CONS write");
    env.cycles(SettleCycles);

    fail_if(env.sb.next_record != first + records, $sformatf(
            "CRING_CONS %0d (%s) with record %0d due let %0d records through, expected %0d",
            value,
            where,
            first,
            env.sb.next_record - first,
            records
            ));
    env.sw.read_reg(RegCringProd, produced);
    fail_if(produced != first + records, $sformatf(
            "CRING_PROD %0d after CRING_CONS %0d (%s), expected %0d",
            produced,
            value,
            where,
            first + records
            ));
    if (record_cycles.size() > seen) begin
      fail_if(record_cycles[seen] < txn.accept_cycle, $sformatf(
              "record %0d presented in cycle %0d, before the CRING_CONS write of cycle %0d took effect",
              first,
              record_cycles[seen],
              txn.accept_cycle - 1
              ));
      if (record_cycles[seen] - txn.accept_cycle < closest_record)
        closest_record = record_cycles[seen] - txn.accept_cycle;

      // records wait on a full ring with the write side free
      fail_if(records > 0 && record_cycles[seen] != response + RecordLatency, $sformatf(
              "record %0d presented %0d edges after the CRING_CONS write's BVALID rose, expected %0d",
              first,
              longint'(record_cycles[seen]) - longint'(response),
              RecordLatency
              ));
    end
  endtask

  // four-record completion ring
  task consumer();
    ppl_tb_job none[$];
    logic [31:0] produced;
    env.setup_rings(4, 2);
    env.sw.enable();
    env.sw.cons_batch = 1000;
    for (int unsigned k = 0; k < 14; k++) env.sw.post(next_job());
    env.sw.kick();
    for (int unsigned polls = 0; polls < 4000; polls++) begin
      env.sw.read_reg(RegCringProd, produced);
      if (produced == 4) break;
      env.cycles(16);
    end
    env.cycles(SettleCycles);
    env.sw.expect_reg(RegCringProd, 4);
    fail_if(env.sb.next_record != 4, $sformatf(
            "%0d records written into a ring of four with CRING_CONS 0", env.sb.next_record));

    free(5, 0, "one ahead of the next record");
    free(16'h8004, 0, "half the index range ahead");
    repeat (4) env.sw.consume(0);
    free(16'hFFFF, 0, "one more than the ring size behind");
    free(0, 0, "the ring size behind");
    free(1, 1, "one less than the ring size behind");
    free(4, 3, "one behind the next record");
    repeat (4) env.sw.consume(0);

    // software takes over
    env.sw.cons_written = 4;
    env.sw.cons_batch   = 1;
    env.sw.run_jobs(none);
    env.sw.wait_idle();
    env.sw.expect_reg(RegCringProd, 14);
    env.sw.expect_reg(RegCringCons, 14);
    $display("ring_indices: earliest record %0d cycles after the CRING_CONS write that freed it",
             closest_record);
  endtask

  task body();
    fork
      watch_bus();
    join_none
    doorbells();
    stops_after_doorbells();
    consumer();
  endtask
endclass
