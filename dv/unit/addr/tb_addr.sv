module tb_addr;
  import ppl_pkg::*;

  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned WatchdogCycles = 2_000_000;
  localparam int unsigned MinLog2 = 7;
  localparam int unsigned MaxLog2 = 12;
  localparam int unsigned MaxErrorsShown = 20;

  logic clk;
  bit   running = 1'b1;
  logic rst_n = 1'b0;

  // the clock stops at the end so that the summary stays the last line
  initial begin
    clk = 1'b0;
    while (running) #5 clk = ~clk;
  end

  // plan sequencer
  logic         job_valid;
  logic         job_ready;
  ppl_job_t     job;
  logic         planned_valid;
  logic         planned_ready;
  ppl_planned_t planned;

  ppl_plan u_plan (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .job_valid_i    (job_valid),
      .job_ready_o    (job_ready),
      .job_i          (job),
      .planned_valid_o(planned_valid),
      .planned_ready_i(planned_ready),
      .planned_o      (planned)
  );

  // address generator with a bank map on every lane
  logic                                                   start;
  ppl_plan_t                                              gen_plan;
  ppl_plan_t                                              map_plan;
  ppl_pass_t                                              gen_pass;
  logic                                                   gen_busy;
  logic                                                   gen_valid;
  logic                                                   gen_ready;
  logic      [       NumLanes-1:0][       IndexWidth-1:0] gen_index;
  logic      [       NumLanes-1:0]                        gen_lane_valid;
  logic      [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] gen_twiddle;
  logic                                                   gen_last;
  logic      [       NumLanes-1:0][        BankWidth-1:0] gen_bank;
  logic      [       NumLanes-1:0][      OffsetWidth-1:0] gen_offset;

  ppl_addr_gen u_addr_gen (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .start_i     (start),
      .plan_i      (gen_plan),
      .pass_i      (gen_pass),
      .busy_o      (gen_busy),
      .valid_o     (gen_valid),
      .ready_i     (gen_ready),
      .index_o     (gen_index),
      .lane_valid_o(gen_lane_valid),
      .twiddle_o   (gen_twiddle),
      .last_o      (gen_last)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_map
    ppl_bank_map u_bank_map (
        .plan_i  (map_plan),
        .index_i (gen_index[lane]),
        .bank_o  (gen_bank[lane]),
        .offset_o(gen_offset[lane])
    );
  end

  // map and reorder sweeps
  ppl_plan_t                   sweep_plan;
  logic      [ IndexWidth-1:0] sweep_index;
  logic      [  BankWidth-1:0] sweep_bank;
  logic      [OffsetWidth-1:0] sweep_offset;
  logic      [ IndexWidth-1:0] sweep_sample;
  logic      [ IndexWidth-1:0] sweep_reversed;

  ppl_bank_map u_sweep_map (
      .plan_i  (sweep_plan),
      .index_i (sweep_index),
      .bank_o  (sweep_bank),
      .offset_o(sweep_offset)
  );

  ppl_digit_reverse u_sweep_reverse (
      .plan_i  (sweep_plan),
      .sample_i(sweep_sample),
      .index_o (sweep_reversed)
  );

  // bookkeeping
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned item_errors = 0;
  int unsigned total_errors = 0;
  int unsigned size_failed[MaxLog2+1];
  int unsigned size_pass_cycles[MaxLog2+1][$];

  function automatic void check(bit condition, string message);
    if (!condition) begin
      item_errors++;
      total_errors++;
      if (total_errors <= MaxErrorsShown) begin
        $display("ERROR %0t: %s", $time, message);
      end
    end
  endfunction

  function automatic void close_item(string name, int unsigned log2_size = 0);
    if (item_errors == 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
      if (log2_size != 0) size_failed[log2_size]++;
      $display("FAIL %s (%0d errors)", name, item_errors);
    end
    item_errors = 0;
  endfunction

  // reference model of the pass schedule
  function automatic int radix_of(int unsigned log2_size, int unsigned pass);
    if (pass > 0) return 8;
    case (log2_size % 3)
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic int pass_count(int unsigned log2_size);
    return (log2_size + 2) / 3;
  endfunction

  // L_p of the schedule, with L_(-1) = 1
  function automatic int span_product(int unsigned log2_size, int pass);
    int product = 1;
    for (int p = 0; p <= pass; p++) product *= radix_of(log2_size, p);
    return product;
  endfunction

  function automatic ppl_radix_e radix_code(int radix);
    case (radix)
      2: return Radix2;
      4: return Radix4;
      default: return Radix8;
    endcase
  endfunction

  function automatic ppl_plan_t model_plan(ppl_job_t j);
    ppl_plan_t plan = '0;
    int size;
    int passes;
    if (j.error != ErrNone || j.p3 != 0 || j.p5 != 0 || j.p2 < MinLog2 || j.p2 > MaxLog2) begin
      return plan;
    end
    size = 1 << j.p2;
    passes = pass_count(j.p2);
    plan.n_log2 = j.p2;
    plan.num_passes = passes;
    plan.first_log2 = $clog2(radix_of(j.p2, 0));
    plan.output_shift = (j.mode == ModeFixed) ? j.schedule[27:24] : 0;
    for (int p = 0; p < passes; p++) begin
      int radix = radix_of(j.p2, p);
      int span = span_product(j.p2, p - 1);
      int length = span_product(j.p2, p);
      plan.passes[p].radix = radix_code(radix);
      plan.passes[p].span_log2 = $clog2(span);
      plan.passes[p].twiddle_shift = $clog2(4096 / length);
      plan.passes[p].store_shift = (j.mode == ModeUnscaled) ? 0 : (radix == 8) ? 2 : (radix == 4) ? 1 : 0;
      plan.passes[p].fixed_shift = (j.mode == ModeFixed) ? (j.schedule >> (3 * p)) & 7 : 0;
    end
    if (span_product(j.p2, passes - 1) != size) $fatal(1, "model schedule does not cover N");
    return plan;
  endfunction

  // digit value d_p of storage index t
  function automatic int digit_of(int unsigned log2_size, int t, int pass);
    return (t / span_product(log2_size, pass - 1)) % radix_of(log2_size, pass);
  endfunction

  function automatic int model_rev(int unsigned log2_size, int t);
    int size = 1 << log2_size;
    int n = 0;
    for (int p = 0; p < pass_count(log2_size); p++) begin
      n += digit_of(log2_size, t, p) * (size / span_product(log2_size, p));
    end
    return n;
  endfunction

  function automatic int model_bank(int unsigned log2_size, int t);
    int weight = 8 / radix_of(log2_size, 0);
    int sum = weight * digit_of(log2_size, t, 0);
    for (int p = 1; p < pass_count(log2_size); p++) sum += digit_of(log2_size, t, p);
    return sum % 8;
  endfunction

  function automatic ppl_plan_t plan_for(int unsigned log2_size);
    ppl_job_t j = '0;
    j.p2 = 4'(log2_size);
    j.error = ErrNone;
    j.mode = ModeDynamic;
    return model_plan(j);
  endfunction

  function automatic ppl_job_t random_job(bit legal);
    ppl_job_t j;
    j.seq = 8'($urandom);
    j.desc_index = 16'($urandom);
    j.tag = 16'($urandom);
    j.p2 = legal ? 4'(MinLog2 + $urandom_range(0, MaxLog2 - MinLog2)) : 4'($urandom);
    j.p3 = ($urandom_range(0, 3) == 0) ? 3'($urandom) : 3'd0;
    j.p5 = ($urandom_range(0, 3) == 0) ? 2'($urandom) : 2'd0;
    j.inverse = 1'($urandom);
    j.mode = ppl_mode_e'($urandom_range(0, 2));
    j.fence = 1'($urandom);
    j.src_addr = {8'($urandom), 32'($urandom)};
    j.dst_addr = {8'($urandom), 32'($urandom)};
    j.src_stride = 16'($urandom);
    j.dst_stride = 16'($urandom);
    j.schedule = ScheduleWidth'($urandom);
    j.error = ($urandom_range(0, 2) == 0) ? ppl_err_e'($urandom_range(1, 9)) : ErrNone;
    if (legal) begin
      j.p3 = '0;
      j.p5 = '0;
    end
    return j;
  endfunction

  // plan stage under traffic
  ppl_planned_t expected_planned[$];
  int unsigned  planned_seen;

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    job_valid = 1'b0;
    start = 1'b0;
    expected_planned.delete();
    repeat (cycles) begin
      @(posedge clk);
      check(!planned_valid && !gen_valid && !gen_busy, "valid or busy during reset");
    end
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic observe_planned();
    ppl_planned_t expected;
    if (!(planned_valid && planned_ready)) return;
    if (expected_planned.size() == 0) begin
      check(0, "planned job without a job in");
      return;
    end
    expected = expected_planned.pop_front();
    planned_seen++;
    check(planned.job == expected.job, $sformatf("job mismatch seq %0d", expected.job.seq));
    check(planned.plan == expected.plan, $sformatf(
          "plan mismatch p2 %0d: got %h expected %h", expected.job.p2, planned.plan, expected.plan
          ));
  endtask

  task automatic run_plan_traffic(int unsigned jobs, int unsigned valid_pct, int unsigned ready_pct,
                                  int unsigned legal_pct, int unsigned reset_at);
    int unsigned sent = 0;
    int unsigned cycle = 0;
    planned_seen = 0;
    @(negedge clk);
    job_valid = 1'b0;
    planned_ready = 1'b0;
    while (sent < jobs || expected_planned.size() != 0) begin
      @(posedge clk);
      cycle++;
      if (cycle > 100 * jobs) begin
        check(0, "plan traffic does not drain");
        break;
      end
      if (job_valid && job_ready) begin
        ppl_planned_t entry;
        entry.job  = job;
        entry.plan = model_plan(job);
        expected_planned.push_back(entry);
        sent++;
      end
      observe_planned();
      // the first job after reset arrives in the first cycle
      if (reset_at != 0 && cycle == reset_at) begin
        apply_reset(3);
        job = random_job(1);
        job_valid = 1'b1;
        continue;
      end
      // an offered job is held until taken
      if (!job_valid || job_ready) begin
        if (sent < jobs && $urandom_range(1, 100) <= valid_pct) begin
          job_valid <= 1'b1;
          job <= random_job($urandom_range(1, 100) <= legal_pct);
        end else begin
          job_valid <= 1'b0;
        end
      end
      planned_ready <= $urandom_range(1, 100) <= ready_pct;
    end
    @(negedge clk);
    job_valid = 1'b0;
    planned_ready = 1'b0;
  endtask

  // one job per cycle with no stalls
  task automatic run_plan_throughput(int unsigned jobs);
    int unsigned accepted = 0;
    int unsigned cycles = 0;
    planned_seen = 0;
    @(negedge clk);
    job_valid = 1'b1;
    job = random_job(1);
    planned_ready = 1'b1;
    while (accepted < jobs) begin
      @(posedge clk);
      cycles++;
      check(job_ready, "plan stage not ready at full rate");
      if (job_valid && job_ready) begin
        ppl_planned_t entry;
        entry.job  = job;
        entry.plan = model_plan(job);
        expected_planned.push_back(entry);
        accepted++;
      end
      observe_planned();
      job <= random_job(1);
    end
    @(negedge clk);
    job_valid = 1'b0;
    while (expected_planned.size() != 0 && cycles < jobs + 10) begin
      @(posedge clk);
      cycles++;
      observe_planned();
    end
    check(expected_planned.size() == 0, "planned jobs missing");
    check(cycles == jobs + 1, $sformatf("%0d jobs took %0d cycles", jobs, cycles));
    @(negedge clk);
    planned_ready = 1'b0;
  endtask

  // one pass through the address generator
  typedef struct {
    int unsigned groups;
    int unsigned cycles;
  } pass_result_t;

  task automatic run_pass(input int unsigned log2_size, input int unsigned pass,
                          input int unsigned ready_pct, input int unsigned reset_after,
                          output pass_result_t result, input bit immediate = 0);
    ppl_plan_t plan = plan_for(log2_size);
    int size = 1 << log2_size;
    int radix = radix_of(log2_size, pass);
    int span = span_product(log2_size, pass - 1);
    int length = span_product(log2_size, pass);
    int butterflies_per_group = NumLanes / radix;
    bit index_seen[] = new[size];
    bit butterfly_seen[] = new[size / radix];
    int unsigned groups = 0;
    int unsigned cycles = 0;
    bit done = 0;

    // start in the first cycle that allows it, or right away after a reset
    if (!immediate) begin
      @(negedge clk);
      while (gen_busy) @(negedge clk);
    end
    gen_plan = plan;
    map_plan = plan;
    gen_pass = plan.passes[pass];
    start = 1'b1;
    gen_ready = $urandom_range(1, 100) <= ready_pct;
    @(posedge clk);
    @(negedge clk);
    start = 1'b0;

    // the pass is latched at start, so scramble the inputs
    gen_plan = ppl_plan_t'({5{$urandom}});
    gen_pass = ppl_pass_t'($urandom);

    while (!done) begin
      @(posedge clk);
      cycles++;
      check(gen_valid == gen_busy, "valid and busy differ");
      if (cycles > 8 * size + 100) begin
        check(0, $sformatf("N=%0d pass %0d does not end", size, pass));
        break;
      end
      if (reset_after != 0 && groups == reset_after) begin
        apply_reset(2);
        result.groups = groups;
        result.cycles = cycles;
        return;
      end
      if (!gen_valid) begin
        check(0, "generator idle inside a pass");
        break;
      end else if (gen_ready) begin
        bit [NumBanks-1:0] bank_hit = '0;
        groups++;
        check(gen_lane_valid == '1, "a lane is not valid");

        // distinct banks
        for (int lane = 0; lane < NumLanes; lane++) begin
          int t = gen_index[lane];
          check(t < size, $sformatf("index %0d out of range", t));
          if (t >= size) continue;
          check(gen_bank[lane] == model_bank(log2_size, t), $sformatf(
                "bank of %0d is %0d, expected %0d", t, gen_bank[lane], model_bank(log2_size, t)));
          check(gen_offset[lane] == t / 8, $sformatf("offset of %0d", t));
          check(!bank_hit[model_bank(log2_size, t)], $sformatf(
                "N=%0d pass %0d group %0d bank %0d used twice",
                size,
                pass,
                groups,
                model_bank(
                    log2_size, t
                )
                ));
          bank_hit[model_bank(log2_size, t)] = 1'b1;
          check(!index_seen[t], $sformatf("index %0d read twice", t));
          index_seen[t] = 1'b1;
        end

        // butterfly shape and twiddles
        for (int k = 0; k < butterflies_per_group; k++) begin
          int first = gen_index[k*radix];
          int j = first % span;
          int b = first - j;
          check(b % length == 0, $sformatf("block start %0d not a multiple of %0d", b, length));
          for (int m = 0; m < radix; m++) begin
            check(gen_index[k*radix+m] == b + m * span + j, $sformatf(
                  "N=%0d pass %0d leg %0d index %0d expected %0d",
                  size,
                  pass,
                  m,
                  gen_index[k*radix+m],
                  b + m * span + j
                  ));
          end
          if (b % length == 0 && b < size) begin
            int id = (b / length) * span + j;
            check(!butterfly_seen[id], $sformatf("butterfly b=%0d j=%0d twice", b, j));
            butterfly_seen[id] = 1'b1;
          end
          if (radix == 8) begin
            for (int m = 1; m < 8; m++) begin
              int expected = (m * j * 4096 / length) % 4096;
              check(gen_twiddle[m-1] == expected, $sformatf(
                    "N=%0d pass %0d j=%0d twiddle %0d is %0d, expected %0d",
                    size,
                    pass,
                    j,
                    m,
                    gen_twiddle[m-1],
                    expected
                    ));
            end
          end
        end
        if (radix != 8) check(gen_twiddle == '0, "twiddle nonzero on a short radix");

        check(gen_last == (groups == size / 8), $sformatf(
              "last_o at group %0d of %0d", groups, size / 8));
        if (gen_last) done = 1;
      end
      @(negedge clk);
      gen_ready = $urandom_range(1, 100) <= ready_pct;
    end

    // busy ends one cycle after the last group
    @(posedge clk);
    check(!gen_busy && !gen_valid, "busy after the last group");

    check(groups == size / 8, $sformatf("%0d groups, expected %0d", groups, size / 8));
    for (int t = 0; t < size; t++) check(index_seen[t], $sformatf("index %0d never read", t));
    for (int id = 0; id < size / radix; id++) begin
      check(butterfly_seen[id], $sformatf("butterfly %0d never issued", id));
    end
    result.groups = groups;
    result.cycles = cycles;
  endtask

  // bank map and digit reversal over a whole buffer
  task automatic sweep_maps(int unsigned log2_size);
    int size = 1 << log2_size;
    bit slot_seen[NumBanks][BankDepth];
    int bank_of[] = new[size];
    sweep_plan = plan_for(log2_size);
    foreach (slot_seen[b, o]) slot_seen[b][o] = 0;

    for (int t = 0; t < size; t++) begin
      sweep_index = IndexWidth'(t);
      #1;
      bank_of[t] = sweep_bank;
      check(sweep_bank == model_bank(log2_size, t), $sformatf(
            "N=%0d bank of %0d is %0d, expected %0d", size, t, sweep_bank, model_bank(log2_size, t)
            ));
      check(sweep_offset == t / 8, $sformatf("N=%0d offset of %0d", size, t));
      check(!slot_seen[sweep_bank][sweep_offset], $sformatf(
            "N=%0d bank %0d offset %0d used twice", size, sweep_bank, sweep_offset));
      slot_seen[sweep_bank][sweep_offset] = 1;
    end

    for (int n = 0; n < size; n++) begin
      sweep_sample = IndexWidth'(n);
      #1;
      check(sweep_reversed < size && model_rev(log2_size, sweep_reversed) == n, $sformatf(
            "N=%0d sample %0d goes to %0d", size, n, sweep_reversed));
    end

    // load beats
    for (int k = 0; k < size / 4; k++) begin
      bit [NumBanks-1:0] hit = '0;
      for (int i = 0; i < 4; i++) begin
        sweep_sample = IndexWidth'(4 * k + i);
        #1;
        sweep_index = sweep_reversed;
        #1;
        check(!hit[sweep_bank], $sformatf("N=%0d load beat %0d bank %0d twice", size, k, sweep_bank
              ));
        hit[sweep_bank] = 1;
      end
    end

    // drain beats
    for (int k = 0; k < size / 4; k++) begin
      bit [NumBanks-1:0] hit = '0;
      for (int i = 0; i < 4; i++) begin
        check(!hit[bank_of[4*k+i]], $sformatf("N=%0d drain beat %0d bank twice", size, k));
        hit[bank_of[4*k+i]] = 1;
      end
    end
  endtask

  // watchdog
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("ERROR watchdog expired after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", tests_passed, tests_failed + 1);
    $fatal(1, "watchdog");
  end

  initial begin
    pass_result_t result;
    int unsigned  seed;
    if (!$value$plusargs("seed=%d", seed)) seed = DefaultSeed;
    void'($urandom(seed));
    $display("seed %0d", seed);
    job_valid = 1'b0;
    job = '0;
    planned_ready = 1'b0;
    start = 1'b0;
    gen_plan = '0;
    map_plan = '0;
    gen_pass = '0;
    gen_ready = 1'b0;
    sweep_plan = '0;
    sweep_index = '0;
    sweep_sample = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // plan stage
    for (int unsigned log2_size = MinLog2; log2_size <= MaxLog2; log2_size++) begin
      for (int mode = 0; mode < 3; mode++) begin
        automatic ppl_job_t j = random_job(1);
        j.p2 = 4'(log2_size);
        j.mode = ppl_mode_e'(mode);
        j.error = ErrNone;
        planned_seen = 0;
        @(negedge clk);
        job = j;
        job_valid = 1'b1;
        planned_ready = 1'b1;
        @(posedge clk);
        check(job_ready, "plan stage not ready");
        expected_planned.push_back('{job: j, plan: model_plan(j)});
        @(negedge clk);
        job_valid = 1'b0;
        @(posedge clk);
        observe_planned();
        check(planned_seen == 1, "directed job not planned");
      end
      close_item($sformatf("plan N=%0d directed", 1 << log2_size), log2_size);
    end

    run_plan_traffic(3000, 70, 60, 50, 0);
    close_item("plan random jobs with backpressure");
    run_plan_traffic(500, 100, 30, 50, 0);
    close_item("plan heavy backpressure");
    run_plan_traffic(800, 80, 70, 50, 400);
    close_item("plan reset in mid-traffic");
    run_plan_traffic(200, 100, 100, 50, 0);
    close_item("plan after reset");
    run_plan_throughput(256);
    close_item("plan throughput one job a cycle");

    // maps and passes for every size
    for (int unsigned log2_size = MinLog2; log2_size <= MaxLog2; log2_size++) begin
      automatic int size = 1 << log2_size;
      sweep_maps(log2_size);
      close_item($sformatf("maps N=%0d", size), log2_size);

      for (int pass = 0; pass < pass_count(log2_size); pass++) begin
        run_pass(log2_size, pass, 100, 0, result);
        check(result.cycles == size / 8, $sformatf(
              "N=%0d pass %0d took %0d cycles, expected %0d", size, pass, result.cycles, size / 8));
        size_pass_cycles[log2_size].push_back(result.cycles);
        close_item($sformatf("N=%0d pass %0d full rate", size, pass), log2_size);

        run_pass(log2_size, pass, 60, 0, result);
        close_item($sformatf("N=%0d pass %0d random stalls", size, pass), log2_size);

        run_pass(log2_size, pass, 15, 0, result);
        close_item($sformatf("N=%0d pass %0d heavy stalls", size, pass), log2_size);
      end
    end

    // size and pass switches in random order
    for (int i = 0; i < 40; i++) begin
      automatic int unsigned log2_size = MinLog2 + $urandom_range(0, MaxLog2 - MinLog2);
      run_pass(log2_size, $urandom_range(0, pass_count(log2_size) - 1), $urandom_range(30, 100), 0,
               result);
    end
    close_item("random size and pass switches");

    // reset in mid-pass, then a clean pass right after
    for (int unsigned log2_size = MinLog2; log2_size <= MaxLog2; log2_size++) begin
      run_pass(log2_size, pass_count(log2_size) - 1, 70, 1 + $urandom_range(0, (1 << log2_size) / 16
               ), result);
      run_pass(log2_size, 0, 70, 0, result, 1);
      close_item($sformatf("N=%0d reset in mid-pass", 1 << log2_size), log2_size);
    end

    // per size summary
    for (int unsigned log2_size = MinLog2; log2_size <= MaxLog2; log2_size++) begin
      automatic string radices = "";
      automatic string cycles = "";
      for (int p = 0; p < pass_count(log2_size); p++) begin
        radices = {radices, $sformatf("%0s%0d", p == 0 ? "" : ",", radix_of(log2_size, p))};
      end
      foreach (size_pass_cycles[log2_size][p]) begin
        cycles = {cycles, $sformatf("%0s%0d", p == 0 ? "" : ",", size_pass_cycles[log2_size][p])};
      end
      $display("N=%-5d radices %-8s cycles per pass %-16s %s", 1 << log2_size, radices, cycles,
               size_failed[log2_size] == 0 ? "ok" : "FAILED");
    end

    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    running = 1'b0;
  end

endmodule
