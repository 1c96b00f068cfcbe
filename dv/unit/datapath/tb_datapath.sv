module tb_datapath;
  import ppl_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0d47;
  localparam int unsigned ButterflyGroups = 120000;
  localparam int unsigned BfpGroups = 60000;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam longint K = 46341;
  localparam real Pi = 3.14159265358979323846;

  typedef logic [31:0] side_t;

  typedef struct {
    longint re;
    longint im;
  } complex_t;

  typedef struct {
    ppl_radix_e radix;
    int shift;
    int store_shift;
    ppl_word_t [NumLanes-1:0] data;
    complex_t twiddle[NumTwiddlePorts];
  } stimulus_t;

  typedef struct {
    ppl_word_t [NumLanes-1:0] words;
    int unsigned sat;
    longint unsigned cycle;
    side_t side;
  } expected_t;

  logic clk;
  logic rst_n = 1'b0;
  longint unsigned cycle = 0;
  int unsigned passed = 0;
  int unsigned failed = 0;
  int unsigned reported = 0;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  longint unsigned clock_count = 0;

  always @(posedge clk) begin
    clock_count++;
    if (clock_count > WatchdogCycles) begin
      $display("watchdog expired at cycle %0d", clock_count);
      $display("%0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog");
    end
  end

  task automatic check(input bit condition, input string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (reported < 20) begin
        reported++;
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask

  // reference arithmetic

  int unsigned operand_ties = 0;
  int unsigned product_ties = 0;
  int unsigned rotation_ties = 0;
  int unsigned store_ties = 0;
  int unsigned operand_clamps = 0;
  int unsigned operand_lifts = 0;
  int unsigned operand_round_clamps = 0;
  int unsigned store_boundary_ties = 0;
  int unsigned scratch_ties = 0;
  int unsigned store_clamps = 0;

  function automatic void bump(ref int unsigned counter);
    counter++;
  endfunction

  function automatic longint rnd(longint value, int bits, ref int unsigned ties);
    longint quotient;
    longint remainder;
    longint half;
    if (bits <= 0) return value;
    quotient = value >>> bits;
    remainder = value - (quotient <<< bits);
    half = longint'(1) <<< (bits - 1);
    if (remainder == half) ties++;
    if (remainder > half || (remainder == half && quotient[0])) quotient++;
    return quotient;
  endfunction

  function automatic longint saturate(longint value, int width, ref int unsigned events,
                                      ref int unsigned clamps);
    longint limit = longint'(1) <<< (width - 1);
    if (value > limit - 1) begin
      events++;
      clamps++;
      return limit - 1;
    end
    if (value < -limit) begin
      events++;
      clamps++;
      return -limit;
    end
    return value;
  endfunction

  function automatic longint round_nearest(real value);
    return value >= 0.0 ? longint'($floor(value + 0.5)) : -longint'($floor(-value + 0.5));
  endfunction

  function automatic complex_t twiddle_model(int index);
    complex_t result;
    real angle = 2.0 * Pi * real'(index) / 4096.0;
    result.re = round_nearest($cos(angle) * 65536.0);
    result.im = round_nearest(-$sin(angle) * 65536.0);
    return result;
  endfunction

  function automatic complex_t times_minus_i(complex_t value, int power);
    complex_t result;
    unique case (power % 4)
      0: result = value;
      1: begin
        result.re = value.im;
        result.im = -value.re;
      end
      2: begin
        result.re = -value.re;
        result.im = -value.im;
      end
      default: begin
        result.re = -value.im;
        result.im = value.re;
      end
    endcase
    return result;
  endfunction

  function automatic complex_t dft4(complex_t x[4], int k);
    /* verilator no_inline_task */
    complex_t result = '{0, 0};
    for (int m = 0; m < 4; m++) begin
      complex_t term = times_minus_i(x[m], m * k);
      result.re += term.re;
      result.im += term.im;
    end
    return result;
  endfunction

  function automatic void butterfly_model(
      input ppl_word_t [NumLanes-1:0] data, input ppl_radix_e radix, input int shift,
      input int store_shift, input complex_t twiddle[NumTwiddlePorts],
      output ppl_word_t [NumLanes-1:0] words, output int unsigned events);
    /* verilator no_inline_task */
    complex_t operand[NumLanes];
    complex_t term[NumLanes];
    complex_t y[NumLanes];
    events = 0;

    // operands
    for (int lane = 0; lane < NumLanes; lane++) begin
      longint re = longint'($signed(data[lane].i));
      longint im = longint'($signed(data[lane].q));
      if (shift > 0) begin
        if (re >>> shift == -131073 && rnd(re, shift, scratch_ties) == -131072) bump(operand_lifts);
        if (im >>> shift == -131073 && rnd(im, shift, scratch_ties) == -131072) bump(operand_lifts);
        if (re >>> shift == 131071 && rnd(re, shift, scratch_ties) == 131072)
          bump(operand_round_clamps);
        if (im >>> shift == 131071 && rnd(im, shift, scratch_ties) == 131072)
          bump(operand_round_clamps);
        re = rnd(re, shift, operand_ties);
        im = rnd(im, shift, operand_ties);
      end else begin
        re = re * (longint'(1) <<< -shift);
        im = im * (longint'(1) <<< -shift);
      end
      operand[lane].re = saturate(re, 18, events, operand_clamps);
      operand[lane].im = saturate(im, 18, events, operand_clamps);
    end

    // twiddles and kernel
    if (radix == Radix8) begin
      complex_t u[4];
      complex_t v[4];
      term[0] = operand[0];
      for (int m = 1; m < 8; m++) begin
        longint x = operand[m].re;
        longint yy = operand[m].im;
        longint c = twiddle[m-1].re;
        longint d = twiddle[m-1].im;
        term[m].re = rnd(x * c - yy * d, 16, product_ties);
        term[m].im = rnd(x * d + yy * c, 16, product_ties);
      end
      for (int m = 0; m < 4; m++) begin
        u[m].re = term[m].re + term[m+4].re;
        u[m].im = term[m].im + term[m+4].im;
        v[m].re = term[m].re - term[m+4].re;
        v[m].im = term[m].im - term[m+4].im;
      end
      begin
        complex_t rotated[4];
        longint x1 = v[1].re;
        longint y1 = v[1].im;
        longint x3 = v[3].re;
        longint y3 = v[3].im;
        rotated[0] = v[0];
        rotated[1].re = rnd(K * (x1 + y1), 16, rotation_ties);
        rotated[1].im = rnd(K * (y1 - x1), 16, rotation_ties);
        rotated[2].re = v[2].im;
        rotated[2].im = -v[2].re;
        rotated[3].re = rnd(K * (y3 - x3), 16, rotation_ties);
        rotated[3].im = rnd(-K * (x3 + y3), 16, rotation_ties);
        for (int q = 0; q < 4; q++) begin
          y[2*q]   = dft4(u, q);
          y[2*q+1] = dft4(rotated, q);
        end
      end
    end else if (radix == Radix4) begin
      for (int block = 0; block < 2; block++) begin
        complex_t x[4];
        for (int m = 0; m < 4; m++) x[m] = operand[4*block+m];
        for (int k = 0; k < 4; k++) y[4*block+k] = dft4(x, k);
      end
    end else begin
      for (int pair = 0; pair < 4; pair++) begin
        y[2*pair].re   = operand[2*pair].re + operand[2*pair+1].re;
        y[2*pair].im   = operand[2*pair].im + operand[2*pair+1].im;
        y[2*pair+1].re = operand[2*pair].re - operand[2*pair+1].re;
        y[2*pair+1].im = operand[2*pair].im - operand[2*pair+1].im;
      end
    end

    // store
    for (int lane = 0; lane < NumLanes; lane++) begin
      int unsigned tie = 0;
      longint re = rnd(y[lane].re, store_shift, tie);
      if (tie != 0) begin
        bump(store_ties);
        if (re == 524288 || re == 524287 || re == -524288) bump(store_boundary_ties);
      end
      words[lane].i = WordWidth'(saturate(re, 20, events, store_clamps));
      words[lane].q =
          WordWidth'(saturate(rnd(y[lane].im, store_shift, store_ties), 20, events, store_clamps));
    end
  endfunction

  // devices under test

  logic                                 bf_valid;
  ppl_radix_e                           bf_radix;
  logic signed  [       ShiftWidth-1:0] bf_shift;
  logic         [                  1:0] bf_store_shift;
  ppl_word_t    [         NumLanes-1:0] bf_data;
  ppl_twiddle_t [  NumTwiddlePorts-1:0] bf_twiddle;
  side_t                                bf_side;
  logic                                 bf_valid_out;
  ppl_word_t    [         NumLanes-1:0] bf_data_out;
  logic         [ButterflySatWidth-1:0] bf_sat;
  side_t                                bf_side_out;

  ppl_butterfly #(
      .side_t(side_t)
  ) u_butterfly (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (bf_valid),
      .radix_i      (bf_radix),
      .shift_i      (bf_shift),
      .store_shift_i(bf_store_shift),
      .data_i       (bf_data),
      .twiddle_i    (bf_twiddle),
      .side_i       (bf_side),
      .valid_o      (bf_valid_out),
      .data_o       (bf_data_out),
      .sat_o        (bf_sat),
      .side_o       (bf_side_out)
  );

  logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] tw_index;
  ppl_twiddle_t [NumTwiddlePorts-1:0] tw_value;

  ppl_twiddle u_twiddle (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .index_i  (tw_index),
      .twiddle_o(tw_value)
  );

  logic                         bfp_valid;
  logic        [  NumLanes-1:0] bfp_lane_valid;
  ppl_word_t   [  NumLanes-1:0] bfp_data;
  logic                         bfp_last;
  ppl_mode_e                    bfp_mode;
  logic        [           2:0] bfp_fixed_shift;
  logic                         bfp_peak_valid;
  logic        [ PeakWidth-1:0] bfp_peak;
  logic signed [ShiftWidth-1:0] bfp_shift;

  ppl_bfp u_bfp (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .valid_i      (bfp_valid),
      .lane_valid_i (bfp_lane_valid),
      .data_i       (bfp_data),
      .last_i       (bfp_last),
      .mode_i       (bfp_mode),
      .fixed_shift_i(bfp_fixed_shift),
      .peak_valid_o (bfp_peak_valid),
      .peak_o       (bfp_peak),
      .shift_o      (bfp_shift)
  );

  // stimulus helpers

  function automatic logic signed [WordWidth-1:0] random_component(int style, int top);
    /* verilator no_inline_task */
    int pick;
    logic signed [WordWidth-1:0] value;
    unique case (style)
      0: begin
        // sign-extended random of top + 1 bits
        value = WordWidth'($urandom);
        return (value <<< (WordWidth - 1 - top)) >>> (WordWidth - 1 - top);
      end
      1: begin
        pick = $urandom_range(0, 7);
        unique case (pick)
          0: return {1'b0, {(WordWidth - 1) {1'b1}}};
          1: return {1'b1, {(WordWidth - 1) {1'b0}}};
          2: return '0;
          3: return '1;
          4: return WordWidth'(131071);
          5: return -WordWidth'(131072);
          6: return WordWidth'($urandom_range(0, 16)) <<< $urandom_range(0, 15);
          default: return -(WordWidth'($urandom_range(0, 16)) <<< $urandom_range(0, 15));
        endcase
      end
      2: return WordWidth'($signed($urandom_range(0, 2047)) - 1024);
      default: begin
        // multiples of half an operand step, for rounding ties
        int bits = $urandom_range(1, 8);
        return WordWidth'($urandom) & ~((WordWidth'(1) << (bits - 1)) - 1);
      end
    endcase
  endfunction

  function automatic complex_t random_twiddle(int style);
    /* verilator no_inline_task */
    complex_t result;
    unique case (style)
      0: result = twiddle_model($urandom_range(0, 4095));
      1: result = twiddle_model(1024 * $urandom_range(0, 3) + 512 * $urandom_range(0, 1));
      2: begin
        // products ending in exactly half an LSB
        result.re = $urandom_range(0, 1) != 0 ? 32768 : -32768;
        result.im = $urandom_range(0, 2) == 0 ? 0 : ($urandom_range(0, 1) != 0 ? 32768 : -32768);
      end
      default: begin
        result.re = longint'($urandom_range(0, 131072)) - 65536;
        result.im = longint'($urandom_range(0, 131072)) - 65536;
      end
    endcase
    return result;
  endfunction

  // butterfly test

  expected_t expected_queue[$];
  int unsigned butterfly_groups_checked = 0;
  int unsigned sat_groups = 0;
  int unsigned radix_seen[3] = '{0, 0, 0};
  int unsigned clean_seen[3] = '{0, 0, 0};
  int unsigned shift_seen[25];

  task automatic butterfly_drive_idle();
    bf_valid = 1'b0;
    bf_radix = Radix8;
    bf_shift = '0;
    bf_store_shift = '0;
    bf_data = '0;
    bf_twiddle = '0;
    bf_side = '0;
  endtask

  task automatic butterfly_check_output();
    if (bf_valid_out) begin
      if (expected_queue.size() == 0) begin
        check(1'b0, "butterfly output without input");
      end else begin
        expected_t expected = expected_queue.pop_front();
        bit words_match = bf_data_out == expected.words;
        check(words_match, $sformatf("butterfly words, side %0d", expected.side));
        if (!words_match && reported < 20) begin
          for (int lane = 0; lane < NumLanes; lane++) begin
            $display("  lane %0d got (%0d, %0d) expected (%0d, %0d)", lane,
                     $signed(bf_data_out[lane].i), $signed(bf_data_out[lane].q),
                     $signed(expected.words[lane].i), $signed(expected.words[lane].q));
          end
        end
        check(bf_sat == ButterflySatWidth'(expected.sat), $sformatf(
              "butterfly sat got %0d expected %0d", bf_sat, expected.sat));
        check(bf_side_out == expected.side, "butterfly side");
        check(cycle - expected.cycle == longint'(ButterflyLatency), $sformatf(
              "butterfly latency %0d", cycle - expected.cycle));
        butterfly_groups_checked++;
        if (expected.sat != 0) sat_groups++;
      end
    end
  endtask

  function automatic logic signed [WordWidth-1:0] boundary_component(int shift);
    /* verilator no_inline_task */
    longint value;
    if (shift > 0) begin
      longint base[4] = '{131071, 131072, -131072, -131073};
      longint half = longint'(1) <<< (shift - 1);
      longint offset[4] = '{0, half - 1, half, half + 1};
      value = base[$urandom_range(0, 3)] * (longint'(1) <<< shift) + offset[$urandom_range(0, 3)];
    end else begin
      longint limit = longint'(1) <<< (17 + shift);
      longint candidate[4] = '{limit - 1, limit, -limit, -limit - 1};
      value = candidate[$urandom_range(0, 3)];
    end
    if (value > 524287 || value < -524288) value = longint'($urandom_range(0, 1023)) - 512;
    return WordWidth'(value);
  endfunction

  function automatic stimulus_t random_group();
    /* verilator no_inline_task */
    stimulus_t group;
    int style;
    int top;

    unique case ($urandom_range(
        0, 5
    ))
      0: group.radix = Radix2;
      1: group.radix = Radix4;
      default: group.radix = Radix8;
    endcase

    // mostly the shift that dynamic scaling would pick for the data, sometimes any
    top = $urandom_range(0, WordWidth - 1);
    unique case ($urandom_range(
        0, 9
    ))
      0, 1, 2: group.shift = $urandom_range(0, 24) - 17;
      3: group.shift = $urandom_range(0, 3) - 1;
      default: group.shift = top + 1 <= 17 ? top + 1 - 17 : top + 1 - 16;
    endcase
    group.store_shift = $urandom_range(0, 2);
    style = $urandom_range(0, 5) < 3 ? 0 : $urandom_range(1, 3);
    for (int lane = 0; lane < NumLanes; lane++) begin
      int lane_style = $urandom_range(0, 7) == 0 ? $urandom_range(0, 3) : style;
      group.data[lane].i = random_component(lane_style, top);
      group.data[lane].q = random_component(lane_style, top);
    end
    begin
      int twiddle_style = $urandom_range(0, 9);
      for (int port = 0; port < NumTwiddlePorts; port++) begin
        group.twiddle[port] = random_twiddle(twiddle_style < 6 ? 0 : twiddle_style - 6);
      end
    end

    // rotation ties, v1 = t1 - t5 with x + y or y - x at an odd multiple of 2^15
    if (group.radix == Radix8 && $urandom_range(0, 7) == 0) begin
      longint x5 = longint'($urandom_range(0, 4095)) - 2048;
      longint y5 = longint'($urandom_range(0, 4095)) - 2048;
      longint y1 = longint'($urandom_range(0, 4095)) - 2048;
      logic signed [WordWidth-1:0] x1 = WordWidth'($urandom_range(
          0, 1
      ) != 0 ? 32768 - y1 + x5 + y5 : -32768 + y1 + x5 - y5);
      group.shift = 0;
      group.twiddle[0] = twiddle_model(0);
      group.twiddle[4] = twiddle_model(0);
      group.data[1].i = x1;
      group.data[1].q = WordWidth'(y1);
      group.data[5].i = WordWidth'(x5);
      group.data[5].q = WordWidth'(y5);
    end
    // operands at the clamp limits of their shift
    if ($urandom_range(0, 7) == 0) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        group.data[lane].i = boundary_component(group.shift);
        group.data[lane].q = boundary_component(group.shift);
      end
    end

    // one store result at the clamp limits, legs made exact by (65536, 65536) twiddles
    if (group.radix == Radix8 && $urandom_range(0, 15) == 0) begin
      int store_shift = $urandom_range(0, 1);
      longint limit = longint'(1) <<< 19;
      longint bound[4] = '{limit - 1, limit, -limit, -limit - 1};
      longint target = bound[$urandom_range(0, 3)] * (longint'(1) <<< store_shift);
      longint remaining;
      if (store_shift != 0) target += longint'($urandom_range(0, 2)) - 1;
      group.shift = 0;
      group.store_shift = store_shift;
      remaining = target;
      for (int leg = 1; leg < NumLanes; leg++) begin
        longint part = target / 16 + longint'($urandom_range(0, 15)) - 8;
        group.twiddle[leg-1].re = 65536;
        group.twiddle[leg-1].im = 65536;
        group.data[leg].i = WordWidth'(part);
        group.data[leg].q = WordWidth'(-part);
        remaining -= 2 * part;
      end
      group.data[0].i = WordWidth'(remaining);
    end
    return group;
  endfunction

  task automatic butterfly_drive_random(int phase);
    int valid_percent;
    stimulus_t group;
    expected_t expected;

    unique case (phase % 3)
      0: valid_percent = 100;
      1: valid_percent = 60;
      default: valid_percent = 15;
    endcase

    if ($urandom_range(0, 99) >= valid_percent) begin
      butterfly_drive_idle();
      for (int lane = 0; lane < NumLanes; lane++) begin
        bf_data[lane] = ppl_word_t'({$urandom, $urandom});
      end
      return;
    end

    group = random_group();
    bf_valid = 1'b1;
    bf_radix = group.radix;
    bf_shift = ShiftWidth'(group.shift);
    bf_store_shift = 2'(group.store_shift);
    bf_data = group.data;
    for (int port = 0; port < NumTwiddlePorts; port++) begin
      bf_twiddle[port].re = TwiddleWidth'(group.twiddle[port].re);
      bf_twiddle[port].im = TwiddleWidth'(group.twiddle[port].im);
    end
    bf_side = $urandom;

    butterfly_model(group.data, group.radix, group.shift, group.store_shift, group.twiddle,
                    expected.words, expected.sat);
    expected.cycle = cycle;
    expected.side  = bf_side;
    expected_queue.push_back(expected);
    radix_seen[int'(group.radix)]++;
    shift_seen[group.shift+17]++;
    if (expected.sat == 0) clean_seen[int'(group.radix)]++;
  endtask

  task automatic run_butterfly();
    int unsigned issued = 0;
    int phase = 0;
    bit reset_done = 1'b0;
    butterfly_drive_idle();
    while (issued < ButterflyGroups || expected_queue.size() != 0) begin
      @(negedge clk);
      cycle++;
      butterfly_check_output();
      if (issued >= ButterflyGroups) begin
        butterfly_drive_idle();
        continue;
      end
      if (issued % 5000 == 0) phase++;

      // reset in mid-traffic drops every group in flight
      if (!reset_done && issued == ButterflyGroups / 2) begin
        reset_done = 1'b1;
        butterfly_drive_random(0);
        rst_n = 1'b0;
        @(negedge clk);
        cycle++;
        check(!bf_valid_out, "butterfly valid low in reset");
        expected_queue.delete();
        rst_n = 1'b1;
        butterfly_drive_random(0);
        issued += 2;
        continue;
      end

      butterfly_drive_random(phase);
      if (bf_valid) issued++;
    end
    butterfly_drive_idle();
    repeat (ButterflyLatency + 2) begin
      @(negedge clk);
      cycle++;
      check(!bf_valid_out, "butterfly idle after the last group");
    end

    // coverage of the corners the arithmetic depends on
    check(operand_ties > 1000, $sformatf("operand ties %0d", operand_ties));
    check(product_ties > 1000, $sformatf("product ties %0d", product_ties));
    check(rotation_ties > 500, $sformatf("rotation ties %0d", rotation_ties));
    check(store_ties > 1000, $sformatf("store ties %0d", store_ties));
    check(operand_clamps > 1000, $sformatf("operand clamps %0d", operand_clamps));
    check(store_clamps > 1000, $sformatf("store clamps %0d", store_clamps));
    check(operand_lifts > 50, $sformatf("operand lifts %0d", operand_lifts));
    check(operand_round_clamps > 50, $sformatf("operand round clamps %0d", operand_round_clamps));
    check(store_boundary_ties > 50, $sformatf("store boundary ties %0d", store_boundary_ties));
    for (int radix = 0; radix < 3; radix++) begin
      check(radix_seen[radix] > 1000, $sformatf("radix %0d groups %0d", radix, radix_seen[radix]));
      check(clean_seen[radix] > 1000, $sformatf(
            "radix %0d clean groups %0d", radix, clean_seen[radix]));
    end
    for (int shift = 0; shift < 25; shift++) begin
      check(shift_seen[shift] > 100, $sformatf("shift %0d groups %0d", shift - 17, shift_seen[shift]
            ));
    end
    $display("butterfly: %0d groups checked, %0d with saturation", butterfly_groups_checked,
             sat_groups);
    $display("butterfly ties: operand %0d, product %0d, rotation %0d, store %0d", operand_ties,
             product_ties, rotation_ties, store_ties);
    $display("butterfly clamps: operand %0d, store %0d", operand_clamps, store_clamps);
    $display("butterfly limits: operand lifts %0d, operand round clamps %0d, store ties %0d",
             operand_lifts, operand_round_clamps, store_boundary_ties);
  endtask

  // twiddle test, every index on every port

  task automatic run_twiddle();
    int index_history[2][NumTwiddlePorts];
    int unsigned checked = 0;
    for (int step = 0; step < 4096 + 2; step++) begin
      @(negedge clk);
      cycle++;
      if (step >= 2) begin
        for (int port = 0; port < NumTwiddlePorts; port++) begin
          complex_t expected = twiddle_model(index_history[1][port]);
          longint   re = longint'($signed(tw_value[port].re));
          longint   im = longint'($signed(tw_value[port].im));
          check(re == expected.re && im == expected.im, $sformatf(
                "twiddle port %0d index %0d got (%0d, %0d) expected (%0d, %0d)",
                port,
                index_history[1][port],
                re,
                im,
                expected.re,
                expected.im
                ));
          checked++;
        end
      end
      index_history[1] = index_history[0];
      for (int port = 0; port < NumTwiddlePorts; port++) begin
        index_history[0][port] = (step + port * 587) % 4096;
        tw_index[port] = TwiddleIndexWidth'(index_history[0][port]);
      end
    end
    $display("twiddle: %0d values checked", checked);
  endtask

  // block floating point test

  task automatic run_bfp();
    logic [PeakWidth-1:0] running = '0;
    bit pending = 1'b0;
    logic [PeakWidth-1:0] pending_peak;
    int pending_shift;
    int unsigned passes = 0;
    int unsigned issued = 0;
    int pass_length = 1;
    int in_pass = 0;

    bfp_valid = 1'b0;
    bfp_last = 1'b0;
    bfp_lane_valid = '0;
    bfp_data = '0;
    bfp_mode = ModeDynamic;
    bfp_fixed_shift = '0;

    while (issued < BfpGroups) begin
      @(negedge clk);
      cycle++;

      // output of the previous cycle
      check(bfp_peak_valid == pending, "bfp peak valid timing");
      if (pending && bfp_peak_valid) begin
        check(bfp_peak == pending_peak && int'(bfp_shift) == pending_shift, $sformatf(
              "bfp peak %0h shift %0d expected %0h %0d",
              bfp_peak,
              bfp_shift,
              pending_peak,
              pending_shift
              ));
        passes++;
      end
      pending = 1'b0;

      // reset in mid-traffic
      if (issued == BfpGroups / 2 && rst_n) begin
        bfp_valid = 1'b1;
        bfp_last = 1'b1;
        rst_n = 1'b0;
        @(negedge clk);
        cycle++;
        check(!bfp_peak_valid, "bfp peak valid low in reset");
        rst_n   = 1'b1;
        running = '0;
        in_pass = 0;
        issued++;
      end

      bfp_valid = $urandom_range(0, 3) != 0;
      bfp_lane_valid = $urandom_range(0, 3) == 0 ? NumLanes'($urandom) : '1;
      begin
        int top = $urandom_range(0, WordWidth - 1);
        for (int lane = 0; lane < NumLanes; lane++) begin
          logic signed [WordWidth-1:0] limit = WordWidth'(1) <<< top;
          bfp_data[lane].i = WordWidth'($urandom) % limit;
          bfp_data[lane].q = WordWidth'($urandom) % limit;
          if ($urandom_range(0, 9) == 0) bfp_data[lane].i = random_component(1, 0);
        end
      end
      bfp_last = 1'b0;
      if (bfp_valid) begin
        issued++;
        in_pass++;
        if (in_pass >= pass_length) begin
          bfp_last = 1'b1;
          in_pass = 0;
          pass_length = $urandom_range(0, 3) == 0 ? 1 : $urandom_range(1, 40);
        end
      end
      bfp_mode = ppl_mode_e'($urandom_range(0, 3));
      bfp_fixed_shift = 3'($urandom);

      // expected
      if (bfp_valid) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (bfp_lane_valid[lane]) begin
            longint re = longint'($signed(bfp_data[lane].i));
            longint im = longint'($signed(bfp_data[lane].q));
            running |= PeakWidth'(re < 0 ? -re - 1 : re);
            running |= PeakWidth'(im < 0 ? -im - 1 : im);
          end
        end
        if (bfp_last) begin
          int bits = 0;
          for (int position = 0; position < PeakWidth; position++) begin
            if (running[position]) bits = position + 1;
          end
          pending = 1'b1;
          pending_peak = running;
          unique case (bfp_mode)
            ModeDynamic: pending_shift = bits <= 17 ? bits - 17 : bits - 16;
            ModeFixed: pending_shift = int'(bfp_fixed_shift);
            default: pending_shift = 0;
          endcase
          running = '0;
        end
      end
    end
    @(negedge clk);
    cycle++;
    check(bfp_peak_valid == pending, "bfp final peak valid");
    if (pending) begin
      check(bfp_peak == pending_peak && int'(bfp_shift) == pending_shift, "bfp final peak");
      passes++;
    end
    bfp_valid = 1'b0;
    bfp_last  = 1'b0;
    check(passes > 2000, $sformatf("bfp passes %0d", passes));
    $display("bfp: %0d passes checked", passes);
  endtask

  initial begin
    process::self().srandom(Seed);
    butterfly_drive_idle();
    tw_index = '0;
    bfp_valid = 1'b0;
    bfp_last = 1'b0;
    bfp_lane_valid = '0;
    bfp_data = '0;
    bfp_mode = ModeDynamic;
    bfp_fixed_shift = '0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    run_twiddle();
    run_bfp();
    run_butterfly();

    if (failed != 0) begin
      $display("%0d passed, %0d failed", passed, failed);
      $fatal(1, "datapath test failed");
    end
    $finish;
  end

  // the summary follows the simulator's own finish message, so it is the last line
  final begin
    if (failed == 0) $display("%0d passed, %0d failed", passed, failed);
  end

endmodule
