module tb_addr;
  import ppl_pkg::*;

  localparam int unsigned DefaultSeed = 1;
  localparam int unsigned WatchdogCycles = 5_000_000;
  localparam int unsigned MaxErrorsShown = 20;
  localparam int unsigned MaxPrecoding = 3240;
  localparam int unsigned StartLatency = 2;

  typedef struct {
    int p2;
    int p3;
    int p5;
  } size_key_t;

  // one pass as the specification describes it
  typedef struct {
    int radix;
    int group;
    int position;
    int span;
    int length;
    int group_size;
    int stride;
    int table_size;
    bit octet;
    int groups;
  } pass_info_t;

  logic clk;
  bit   running = 1'b1;
  logic rst_n = 1'b0;

  // the clock stops at the end so that the summary stays the last line
  initial begin
    clk = 1'b0;
    while (running) #5 clk = ~clk;
  end

  // plan stage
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
  logic      [       NumLanes-1:0][        BankWidth-1:0] gen_odd_sum;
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
      .odd_sum_o   (gen_odd_sum),
      .lane_valid_o(gen_lane_valid),
      .twiddle_o   (gen_twiddle),
      .last_o      (gen_last)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane_map
    ppl_bank_map u_bank_map (
        .plan_i   (map_plan),
        .index_i  (gen_index[lane]),
        .odd_sum_i(gen_odd_sum[lane]),
        .bank_o   (gen_bank[lane]),
        .offset_o (gen_offset[lane])
    );
  end

  // whole-buffer sweep of the bank map
  ppl_plan_t                   sweep_plan;
  logic      [ IndexWidth-1:0] sweep_index;
  logic      [  BankWidth-1:0] sweep_odd_sum;
  logic      [  BankWidth-1:0] sweep_bank;
  logic      [OffsetWidth-1:0] sweep_offset;

  ppl_bank_map u_sweep_map (
      .plan_i   (sweep_plan),
      .index_i  (sweep_index),
      .odd_sum_i(sweep_odd_sum),
      .bank_o   (sweep_bank),
      .offset_o (sweep_offset)
  );

  // bookkeeping
  int unsigned tests_passed = 0;
  int unsigned tests_failed = 0;
  int unsigned item_errors = 0;
  int unsigned item_comparisons = 0;
  int unsigned total_errors = 0;
  int unsigned items_closed = 0;
  int unsigned plans_compared = 0;
  int unsigned entries_compared = 0;
  int unsigned groups_compared = 0;
  int unsigned items_planned = 0;
  int unsigned plans_planned = 0;
  int unsigned entries_planned = 0;
  int unsigned groups_planned = 0;
  size_key_t   sizes                [$];
  bit          size_failed          [int];
  string       size_cycles          [int];

  function automatic void check(bit condition, string message);
    item_comparisons++;
    if (!condition) begin
      item_errors++;
      total_errors++;
      if (total_errors <= MaxErrorsShown) begin
        $display("ERROR %0t: %s", $time, message);
      end
    end
  endfunction

  function automatic void close_item(string name, int size = 0);
    items_closed++;
    if (item_errors == 0 && item_comparisons != 0) begin
      tests_passed++;
    end else begin
      tests_failed++;
      if (size != 0) size_failed[size] = 1;
      $display("FAIL %s (%0d errors, %0d comparisons)", name, item_errors, item_comparisons);
    end
    item_errors = 0;
    item_comparisons = 0;
  endfunction

  // reference model of sizes, groups and passes
  function automatic int power(int base, int exponent);
    int value = 1;
    repeat (exponent) value *= base;
    return value;
  endfunction

  function automatic int size_of(size_key_t k);
    return power(2, k.p2) * power(3, k.p3) * power(5, k.p5);
  endfunction

  function automatic bit legal(size_key_t k);
    bit ofdm = k.p2 >= 7 && k.p2 <= 12 && k.p3 == 0 && k.p5 == 0;
    bit precoding = k.p2 >= 2 && k.p3 >= 1 && size_of(k) <= MaxPrecoding;
    return ofdm || precoding;
  endfunction

  function automatic int first_radix(size_key_t k);
    case (k.p2 % 3)
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic int passes2(size_key_t k);
    return (k.p2 + 2) / 3;
  endfunction

  function automatic int pass_count(size_key_t k);
    return passes2(k) + k.p3 + k.p5;
  endfunction

  function automatic pass_info_t pass_info(size_key_t k, int pass);
    pass_info_t info;
    int n2 = power(2, k.p2);
    int n3 = power(3, k.p3);
    int n = size_of(k);
    info.octet = 0;
    if (pass < passes2(k)) begin
      info.group = 2;
      info.position = pass;
      info.radix = (pass == 0) ? first_radix(k) : 8;
      info.span = (pass == 0) ? 1 : first_radix(k) * power(8, pass - 1);
      info.group_size = n2;
      info.stride = 1;
      info.table_size = 4096;
      info.octet = pass == 0;
    end else if (pass < passes2(k) + k.p3) begin
      info.group = 3;
      info.position = pass - passes2(k);
      info.radix = 3;
      info.span = power(3, info.position);
      info.group_size = n3;
      info.stride = n2;
      info.table_size = 729;
    end else begin
      info.group = 5;
      info.position = pass - passes2(k) - k.p3;
      info.radix = 5;
      info.span = power(5, info.position);
      info.group_size = power(5, k.p5);
      info.stride = n2 * n3;
      info.table_size = 125;
    end
    info.length = info.span * info.radix;
    if (info.octet) info.groups = (n + 7) / 8;
    else if (info.radix == 8) info.groups = n / 8;
    else if (info.radix == 3) info.groups = n / 6;
    else info.groups = n / 5;
    return info;
  endfunction

  // (t3 base-3 digit sum + t5 base-5 digit sum) mod 8
  function automatic int model_odd_sum(size_key_t k, int t);
    int n2 = power(2, k.p2);
    int n3 = power(3, k.p3);
    int rest = t / n2;
    int t3 = rest % n3;
    int t5 = rest / n3;
    int sum = 0;
    for (int i = 0; i < k.p3; i++) begin
      sum += t3 % 3;
      t3 /= 3;
    end
    for (int i = 0; i < k.p5; i++) begin
      sum += t5 % 5;
      t5 /= 5;
    end
    return sum % 8;
  endfunction

  function automatic int model_bank(size_key_t k, int t);
    int n2 = power(2, k.p2);
    int r0 = first_radix(k);
    int t2 = t % n2;
    int sum = (8 / r0) * (t2 % r0);
    t2 /= r0;
    for (int p = 1; p < passes2(k); p++) begin
      sum += t2 % 8;
      t2 /= 8;
    end
    return (sum + model_odd_sum(k, t)) % 8;
  endfunction

  function automatic int inverse_mod(int value, int modulus);
    if (modulus == 1) return 0;
    for (int x = 1; x < modulus; x++) begin
      if ((value * x) % modulus == 1) return x;
    end
    return -1;
  endfunction

  function automatic ppl_radix_e radix_code(int radix);
    case (radix)
      2: return Radix2;
      4: return Radix4;
      3: return Radix3;
      5: return Radix5;
      default: return Radix8;
    endcase
  endfunction

  function automatic ppl_plan_t model_plan(ppl_job_t j);
    ppl_plan_t plan = '0;
    size_key_t k;
    int n, n2, n3, n5, c3, c5;
    k = '{p2: j.p2, p3: j.p3, p5: j.p5};
    if (j.error != ErrNone || !legal(k)) return plan;
    n = size_of(k);
    n2 = power(2, k.p2);
    n3 = power(3, k.p3);
    n5 = power(5, k.p5);
    plan.size = n;
    plan.n2_log2 = k.p2;
    plan.p3 = k.p3;
    plan.p5 = k.p5;
    plan.n3 = n3;
    plan.n5 = n5;
    plan.n23 = n2 * n3;
    plan.c2 = inverse_mod((n / n2) % n2, n2);
    c3 = inverse_mod((n / n3) % n3, n3);
    c5 = inverse_mod((n / n5) % n5, n5);
    for (int i = 0; i < MaxDigits3; i++) begin
      plan.c3[i] = c3 % 3;
      c3 /= 3;
      plan.place3[i] = (i < k.p3) ? n2 * power(3, i) : 0;
    end
    for (int i = 0; i < MaxDigits5; i++) begin
      plan.c5[i] = c5 % 5;
      c5 /= 5;
      plan.place5[i] = (i < k.p5) ? n2 * n3 * power(5, i) : 0;
    end
    plan.num_passes   = pass_count(k);
    plan.first_log2   = $clog2(first_radix(k));
    plan.output_shift = (j.mode == ModeFixed) ? j.schedule[27:24] : 0;
    for (int p = 0; p < MaxPasses; p++) begin
      plan.passes[p].fixed_shift = (j.mode == ModeFixed) ? (j.schedule >> (3 * p)) & 7 : 0;
    end
    for (int p = 0; p < pass_count(k); p++) begin
      pass_info_t info = pass_info(k, p);
      int h, g;
      plan.passes[p].radix = radix_code(info.radix);
      if (info.group == 2) begin
        plan.passes[p].span_log2 = $clog2(info.span);
        plan.passes[p].twiddle_shift = $clog2(4096 / info.length);
      end else begin
        plan.passes[p].digit = info.position;
      end
      g = ppl_ref_pkg::ppl_ref_model::gain_of(info.radix, int'(j.mode));
      h = ppl_ref_pkg::ppl_ref_model::store_shift(info.radix, int'(j.mode));
      plan.passes[p].gain = g;
      plan.passes[p].store_shift = h;
    end
    return plan;
  endfunction

  function automatic ppl_job_t size_job(size_key_t k, ppl_mode_e mode);
    ppl_job_t j = '0;
    j.p2 = k.p2;
    j.p3 = k.p3;
    j.p5 = k.p5;
    j.mode = mode;
    j.error = ErrNone;
    return j;
  endfunction

  function automatic ppl_job_t random_job(bit with_errors);
    ppl_job_t  j;
    size_key_t k = sizes[$urandom_range(0, sizes.size()-1)];
    j.seq = 8'($urandom);
    j.desc_index = 16'($urandom);
    j.tag = 16'($urandom);
    j.p2 = k.p2;
    j.p3 = k.p3;
    j.p5 = k.p5;
    j.inverse = 1'($urandom);
    j.mode = ppl_mode_e'($urandom_range(0, 2));
    j.fence = 1'($urandom);
    j.src_addr = {8'($urandom), 32'($urandom)};
    j.dst_addr = {8'($urandom), 32'($urandom)};
    j.src_stride = 16'($urandom);
    j.dst_stride = 16'($urandom);
    j.schedule = ScheduleWidth'($urandom);
    j.error = ErrNone;
    // failing jobs carry any exponents and must get a zero plan
    if (with_errors && $urandom_range(0, 2) == 0) begin
      j.error = ppl_err_e'($urandom_range(1, 9));
      j.p2 = 4'($urandom);
      j.p3 = 3'($urandom);
      j.p5 = 2'($urandom);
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
    plans_compared++;
    check(planned.job == expected.job, $sformatf("job mismatch seq %0d", expected.job.seq));
    check(planned.plan == expected.plan, $sformatf(
          "plan mismatch p2 %0d p3 %0d p5 %0d mode %0d: got %h expected %h",
          expected.job.p2,
          expected.job.p3,
          expected.job.p5,
          expected.job.mode,
          planned.plan,
          expected.plan
          ));
  endtask

  task automatic run_plan_traffic(int unsigned jobs, int unsigned valid_pct, int unsigned ready_pct,
                                  int unsigned reset_at);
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
        expected_planned.push_back('{job: job, plan: model_plan(job)});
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
      if (!job_valid || job_ready) begin
        if (sent < jobs && $urandom_range(1, 100) <= valid_pct) begin
          job_valid <= 1'b1;
          job <= random_job(1);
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

  // one pass through the address generator
  typedef struct {
    int unsigned groups;
    int unsigned cycles;
    int unsigned latency;
  } pass_result_t;

  task automatic run_pass(input size_key_t k, input int pass, input int unsigned ready_pct,
                          input int unsigned reset_after, output pass_result_t result,
                          input bit immediate = 0);
    ppl_plan_t plan = model_plan(size_job(k, ModeDynamic));
    pass_info_t info = pass_info(k, pass);
    int n = size_of(k);
    int r = info.radix;
    int r0 = first_radix(k);
    int butterflies = (info.octet || r == 3) ? ((r == 3) ? 2 : NumLanes / r) : 1;
    int lanes_used = info.octet ? NumLanes : butterflies * r;
    bit index_seen[] = new[n];
    bit leg_zero_seen[] = new[n];
    int unsigned butterfly_count = 0;
    int unsigned groups = 0;
    int unsigned cycles = 0;
    int unsigned first_valid = 0;
    bit done = 0;
    string where;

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
    gen_plan = ppl_plan_t'({32{$urandom}});
    gen_pass = ppl_pass_t'($urandom);

    while (!done) begin
      @(posedge clk);
      cycles++;
      where = $sformatf("N=%0d pass %0d group %0d", n, pass, groups);
      check(gen_busy || !gen_valid, "valid without busy");
      if (cycles > 8 * n + 100) begin
        check(0, $sformatf("N=%0d pass %0d does not end", n, pass));
        break;
      end
      if (reset_after != 0 && groups == reset_after) begin
        apply_reset(2);
        result.groups = groups;
        return;
      end
      if (!gen_busy) begin
        check(0, $sformatf("%s: generator idle inside a pass", where));
        break;
      end
      if (gen_valid && first_valid == 0) first_valid = cycles;
      if (gen_valid && gen_ready) begin
        bit [NumBanks-1:0] bank_hit = '0;
        groups++;
        groups_compared++;

        // lanes, indices and banks
        for (int lane = 0; lane < NumLanes; lane++) begin
          int t = gen_index[lane];
          bit expect_valid = info.octet ? (8 * (groups - 1) + lane < n) : lane < lanes_used;
          check(gen_lane_valid[lane] == expect_valid, $sformatf(
                "%s lane %0d valid %0d", where, lane, gen_lane_valid[lane]));
          if (!gen_lane_valid[lane]) continue;
          check(t < n, $sformatf("%s: index %0d out of range", where, t));
          if (t >= n) continue;
          check(gen_odd_sum[lane] == model_odd_sum(k, t), $sformatf(
                "%s: odd sum of %0d is %0d, expected %0d",
                where,
                t,
                gen_odd_sum[lane],
                model_odd_sum(
                    k, t
                )
                ));
          check(gen_bank[lane] == model_bank(k, t), $sformatf(
                "%s: bank of %0d is %0d, expected %0d", where, t, gen_bank[lane], model_bank(k, t)
                ));
          check(gen_offset[lane] == t / 8, $sformatf("%s: offset of %0d", where, t));
          check(!bank_hit[gen_bank[lane]], $sformatf(
                "%s: bank %0d used twice", where, gen_bank[lane]));
          bank_hit[gen_bank[lane]] = 1'b1;
          check(!index_seen[t], $sformatf("%s: index %0d read twice", where, t));
          index_seen[t] = 1'b1;
        end

        // butterfly legs and twiddles
        for (int k_bf = 0; k_bf < butterflies; k_bf++) begin
          int first_lane = k_bf * r;
          int t0 = gen_index[first_lane];
          int t_low = t0 % info.stride;
          int rest = t0 / info.stride;
          int t_g = rest % info.group_size;
          int t_high = rest / info.group_size;
          int j = t_g % info.span;
          int b = t_g - j;
          if (!gen_lane_valid[first_lane]) continue;
          check(b % info.length == 0, $sformatf(
                "%s: block start %0d not a multiple of %0d", where, b, info.length));
          check(!leg_zero_seen[t0], $sformatf("%s: butterfly at %0d issued twice", where, t0));
          leg_zero_seen[t0] = 1'b1;
          butterfly_count++;
          for (int m = 0; m < r; m++) begin
            int expected = t_low + info.stride * (b + m * info.span + j + info.group_size * t_high);
            check(gen_index[first_lane+m] == expected, $sformatf(
                  "%s: butterfly %0d leg %0d index %0d, expected %0d",
                  where,
                  k_bf,
                  m,
                  gen_index[first_lane+m],
                  expected
                  ));
            if (m > 0 && !info.octet) begin
              int twiddle = (m * j * info.table_size / info.length) % info.table_size;
              check(gen_twiddle[m-1] == twiddle, $sformatf(
                    "%s: butterfly %0d j=%0d port %0d is %0d, expected %0d",
                    where,
                    k_bf,
                    j,
                    m - 1,
                    gen_twiddle[m-1],
                    twiddle
                    ));
            end
          end
        end
        if (info.octet) check(gen_twiddle == '0, $sformatf("%s: twiddle nonzero", where));

        // the second radix-3 butterfly sits r0 / 2 above the first
        if (r == 3) begin
          check((gen_index[0] / (r0 / 2)) % 2 == 0, $sformatf(
                "%s: first butterfly at %0d has bit log2(r0)-1 set", where, gen_index[0]));
          check(gen_index[3] == gen_index[0] + r0 / 2, $sformatf(
                "%s: second butterfly at %0d, first at %0d", where, gen_index[3], gen_index[0]));
        end

        check(gen_last == (groups == info.groups), $sformatf(
              "%s: last_o %0d of %0d groups", where, gen_last, info.groups));
        if (gen_last) begin
          done = 1;
          result.cycles = cycles - first_valid + 1;
        end
      end
      @(negedge clk);
      gen_ready = $urandom_range(1, 100) <= ready_pct;
    end

    // busy ends with the last group
    @(posedge clk);
    check(!gen_busy && !gen_valid, "busy after the last group");

    check(groups == info.groups, $sformatf(
          "N=%0d pass %0d: %0d groups, expected %0d", n, pass, groups, info.groups));
    check(butterfly_count == n / r, $sformatf(
          "N=%0d pass %0d: %0d butterflies, expected %0d", n, pass, butterfly_count, n / r));
    for (int t = 0; t < n; t++) begin
      check(index_seen[t], $sformatf("N=%0d pass %0d: index %0d never read", n, pass, t));
    end
    result.groups  = groups;
    result.latency = first_valid;
  endtask

  // (bank, offset) over a whole buffer
  task automatic sweep_map(size_key_t k);
    int n = size_of(k);
    bit slot_seen[NumBanks][BankDepth];
    sweep_plan = model_plan(size_job(k, ModeDynamic));
    foreach (slot_seen[b, o]) slot_seen[b][o] = 0;
    for (int t = 0; t < n; t++) begin
      sweep_index   = IndexWidth'(t);
      sweep_odd_sum = BankWidth'(model_odd_sum(k, t));
      #1;
      entries_compared++;
      check(sweep_bank == model_bank(k, t), $sformatf(
            "N=%0d bank of %0d is %0d, expected %0d", n, t, sweep_bank, model_bank(k, t)));
      check(sweep_offset == t / 8, $sformatf("N=%0d offset of %0d", n, t));
      check(!slot_seen[sweep_bank][sweep_offset], $sformatf(
            "N=%0d bank %0d offset %0d used twice", n, sweep_bank, sweep_offset));
      slot_seen[sweep_bank][sweep_offset] = 1;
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

    for (int p2 = 0; p2 <= 12; p2++) begin
      for (int p3 = 0; p3 <= 7; p3++) begin
        for (int p5 = 0; p5 <= 3; p5++) begin
          automatic size_key_t k = '{p2: p2, p3: p3, p5: p5};
          if (legal(k)) sizes.push_back(k);
        end
      end
    end
    check(sizes.size() == 59, $sformatf("%0d legal sizes, expected 59", sizes.size()));
    close_item("size list");

    // planned counts, from the size list alone
    items_planned = 4 + 1 + 12;
    plans_planned = 3 * sizes.size() + 2000 + 300;
    foreach (sizes[s]) begin
      items_planned += 1 + 3 * pass_count(sizes[s]);
      entries_planned += size_of(sizes[s]);
      for (int pass = 0; pass < pass_count(sizes[s]); pass++) begin
        groups_planned += 3 * pass_info(sizes[s], pass).groups;
      end
    end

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
    sweep_odd_sum = '0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // plan stage, every size in every mode
    foreach (sizes[s]) begin
      for (int mode = 0; mode < 3; mode++) begin
        automatic ppl_job_t j = random_job(0);
        j.p2 = sizes[s].p2;
        j.p3 = sizes[s].p3;
        j.p5 = sizes[s].p5;
        j.mode = ppl_mode_e'(mode);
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
    end
    close_item("plan of every size and mode");

    run_plan_traffic(2000, 70, 60, 0);
    close_item("plan random jobs with backpressure");
    run_plan_traffic(600, 80, 70, 300);
    close_item("plan reset in mid-traffic");

    // bank map and every pass of every size
    foreach (sizes[s]) begin
      automatic size_key_t k = sizes[s];
      automatic int n = size_of(k);
      automatic string cycles = "";
      sweep_map(k);
      close_item($sformatf("map N=%0d", n), n);

      for (int pass = 0; pass < pass_count(k); pass++) begin
        automatic pass_info_t info = pass_info(k, pass);
        run_pass(k, pass, 100, 0, result);
        check(result.cycles == info.groups, $sformatf(
              "N=%0d pass %0d took %0d cycles, expected %0d", n, pass, result.cycles, info.groups));
        check(result.latency == StartLatency, $sformatf(
              "N=%0d pass %0d first group %0d cycles after start", n, pass, result.latency));
        cycles = {cycles, $sformatf("%0s%0d", pass == 0 ? "" : ",", result.cycles)};
        close_item($sformatf("N=%0d pass %0d full rate", n, pass), n);

        run_pass(k, pass, 60, 0, result);
        close_item($sformatf("N=%0d pass %0d random stalls", n, pass), n);

        run_pass(k, pass, 15, 0, result);
        close_item($sformatf("N=%0d pass %0d heavy stalls", n, pass), n);
      end
      size_cycles[n] = cycles;
    end

    // size and pass switches in random order
    for (int i = 0; i < 60; i++) begin
      automatic size_key_t k = sizes[$urandom_range(0, sizes.size()-1)];
      run_pass(k, $urandom_range(0, pass_count(k) - 1), $urandom_range(30, 100), 0, result);
    end
    close_item("random size and pass switches");

    // reset in mid-pass, then a clean pass right after
    for (int i = 0; i < 12; i++) begin
      automatic size_key_t k = sizes[$urandom_range(0, sizes.size()-1)];
      automatic int last_pass = pass_count(k) - 1;
      automatic pass_info_t info = pass_info(k, last_pass);
      run_pass(k, last_pass, 70, 1 + $urandom_range(0, info.groups - 2), result);
      run_pass(k, 0, 70, 0, result, 1);
      close_item($sformatf("N=%0d reset in mid-pass", size_of(k)), size_of(k));
    end

    // per size summary
    foreach (sizes[s]) begin
      automatic int n = size_of(sizes[s]);
      automatic string radices = "";
      for (int p = 0; p < pass_count(sizes[s]); p++) begin
        radices = {radices, $sformatf("%0s%0d", p == 0 ? "" : ",", pass_info(sizes[s], p).radix)};
      end
      $display("N=%-5d radices %-14s cycles per pass %-28s %s", n, radices, size_cycles[n],
               size_failed.exists(n) ? "FAILED" : "ok");
    end

    $display(
        "addr: %0d items closed (%0d planned), %0d plans compared (%0d planned), %0d map entries compared (%0d planned), %0d groups compared (%0d planned)",
        items_closed, items_planned, plans_compared, plans_planned, entries_compared,
        entries_planned, groups_compared, groups_planned);
    $display("%0d passed, %0d failed", tests_passed, tests_failed);
    running = 1'b0;
  end

endmodule
