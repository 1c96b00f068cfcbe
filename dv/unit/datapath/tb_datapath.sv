module tb_datapath;
  import ppl_pkg::*;

  localparam int unsigned Seed = 32'h5eed_0d47;
  localparam int unsigned ButterflyGroups = 200000;
  localparam int unsigned BfpGroups = 60000;
  localparam longint unsigned WatchdogCycles = 2_000_000;
  localparam longint K = 46341;
  localparam longint S3 = 56756;
  localparam longint K2 = 36636;
  localparam longint S1 = 62328;
  localparam longint S12 = 100850;
  localparam longint S1M2 = 23807;
  localparam int unsigned NumRadices = 5;
  localparam real Pi = 3.14159265358979323846;

  // planned counts, less the groups in flight at the reset and the two driven around it
  localparam int unsigned ButterflyGroupsPlanned = ButterflyGroups - ButterflyLatency - 2;
  localparam int unsigned TwiddleValuesPlanned = 4096 * NumTwiddlePorts + 729 * 2 + 125 * 4;
  localparam int unsigned BfpPassesPlanned = 2001;

  typedef logic [31:0] side_t;

  typedef struct {
    longint re;
    longint im;
  } complex_t;

  typedef struct {
    ppl_radix_e radix;
    int shift;
    int store_shift;
    logic [NumLanes-1:0] lane_valid;
    int extreme;
    ppl_word_t [NumLanes-1:0] data;
    complex_t twiddle[NumTwiddlePorts];
  } stimulus_t;

  typedef struct {
    ppl_word_t [NumLanes-1:0] words;
    logic [NumLanes-1:0] compared;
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
  int unsigned winograd_ties = 0;
  int unsigned hidden_events = 0;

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

  function automatic complex_t table_model(int points, int index);
    complex_t result;
    real angle = 2.0 * Pi * real'(index) / real'(points);
    result.re = round_nearest($cos(angle) * 65536.0);
    result.im = round_nearest(-$sin(angle) * 65536.0);
    return result;
  endfunction

  function automatic complex_t twiddle_model(int index);
    return table_model(4096, index);
  endfunction

  function automatic complex_t cmul(complex_t operand, complex_t twiddle);
    complex_t result;
    result.re = rnd(operand.re * twiddle.re - operand.im * twiddle.im, 16, product_ties);
    result.im = rnd(operand.re * twiddle.im + operand.im * twiddle.re, 16, product_ties);
    return result;
  endfunction

  function automatic complex_t add(complex_t first, complex_t second);
    complex_t result;
    result.re = first.re + second.re;
    result.im = first.im + second.im;
    return result;
  endfunction

  function automatic complex_t subtract(complex_t first, complex_t second);
    complex_t result;
    result.re = first.re - second.re;
    result.im = first.im - second.im;
    return result;
  endfunction

  function automatic complex_t scale(complex_t value, longint factor);
    complex_t result;
    result.re = value.re * factor;
    result.im = value.im * factor;
    return result;
  endfunction

  function automatic complex_t constant_product(complex_t value, longint constant, int bits);
    complex_t result;
    result.re = rnd(constant * value.re, bits, winograd_ties);
    result.im = rnd(constant * value.im, bits, winograd_ties);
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

  function automatic void radix3_model(complex_t t[3], output complex_t z[3]);
    complex_t u = add(t[1], t[2]);
    complex_t v = subtract(t[1], t[2]);
    complex_t c = subtract(scale(t[0], 2), u);
    complex_t w = constant_product(v, S3, 15);
    z[0] = add(scale(t[0], 2), scale(u, 2));
    z[1] = add(c, times_minus_i(w, 1));
    z[2] = subtract(c, times_minus_i(w, 1));
  endfunction

  function automatic void radix5_model(complex_t t[5], output complex_t z[5]);
    complex_t a1 = add(t[1], t[4]);
    complex_t b1 = subtract(t[1], t[4]);
    complex_t a2 = add(t[2], t[3]);
    complex_t b2 = subtract(t[2], t[3]);
    complex_t a = add(a1, a2);
    complex_t d = subtract(a1, a2);
    complex_t b = add(b1, b2);
    complex_t m2 = constant_product(d, K2, 14);
    complex_t m3 = constant_product(b, S1, 14);
    complex_t m4 = constant_product(b1, S12, 14);
    complex_t m5 = constant_product(b2, S1M2, 14);
    complex_t c = subtract(scale(t[0], 4), a);
    complex_t p1 = add(c, m2);
    complex_t p2 = subtract(c, m2);
    complex_t q1 = subtract(m3, m5);
    complex_t q2 = subtract(m4, m3);
    z[0] = add(scale(t[0], 4), scale(a, 4));
    z[1] = add(p1, times_minus_i(q1, 1));
    z[4] = subtract(p1, times_minus_i(q1, 1));
    z[2] = add(p2, times_minus_i(q2, 1));
    z[3] = subtract(p2, times_minus_i(q2, 1));
  endfunction

  // lanes that carry a leg of the radix
  function automatic logic [NumLanes-1:0] radix_lanes(ppl_radix_e radix);
    unique case (radix)
      Radix3:  return 8'b0011_1111;
      Radix5:  return 8'b0001_1111;
      default: return '1;
    endcase
  endfunction

  function automatic void butterfly_model(
      input ppl_word_t [NumLanes-1:0] data, input logic [NumLanes-1:0] lane_valid,
      input ppl_radix_e radix, input int shift, input int store_shift,
      input complex_t twiddle[NumTwiddlePorts], output ppl_word_t [NumLanes-1:0] words,
      output int unsigned events, output int unsigned hidden);
    /* verilator no_inline_task */
    complex_t operand[NumLanes];
    complex_t term[NumLanes];
    complex_t y[NumLanes];
    int unsigned lane_events[NumLanes];
    logic [NumLanes-1:0] counted = lane_valid & radix_lanes(radix);
    events = 0;
    hidden = 0;
    for (int lane = 0; lane < NumLanes; lane++) lane_events[lane] = 0;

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
      operand[lane].re = saturate(re, 18, lane_events[lane], operand_clamps);
      operand[lane].im = saturate(im, 18, lane_events[lane], operand_clamps);
    end

    // twiddles and kernel
    for (int lane = 0; lane < NumLanes; lane++) y[lane] = '{0, 0};
    if (radix == Radix3) begin
      for (int butterfly = 0; butterfly < 2; butterfly++) begin
        complex_t t[3];
        complex_t z[3];
        t[0] = operand[3*butterfly];
        t[1] = cmul(operand[3*butterfly+1], twiddle[0]);
        t[2] = cmul(operand[3*butterfly+2], twiddle[1]);
        radix3_model(t, z);
        for (int k = 0; k < 3; k++) y[3*butterfly+k] = z[k];
      end
    end else if (radix == Radix5) begin
      complex_t t[5];
      complex_t z[5];
      t[0] = operand[0];
      for (int m = 1; m < 5; m++) t[m] = cmul(operand[m], twiddle[m-1]);
      radix5_model(t, z);
      for (int k = 0; k < 5; k++) y[k] = z[k];
    end else if (radix == Radix8) begin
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
      words[lane].i = WordWidth'(saturate(re, 20, lane_events[lane], store_clamps));
      words[lane].q = WordWidth'(
          saturate(rnd(y[lane].im, store_shift, store_ties), 20, lane_events[lane], store_clamps));
    end

    // only lanes of the butterfly that hold a valid index count
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (counted[lane]) begin
        events += lane_events[lane];
      end else begin
        hidden += lane_events[lane];
      end
    end
  endfunction

  // devices under test

  logic                                 bf_valid;
  logic         [         NumLanes-1:0] bf_lane_valid;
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
      .lane_valid_i (bf_lane_valid),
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

  ppl_table_e tw_table;
  logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] tw_index;
  ppl_twiddle_t [NumTwiddlePorts-1:0] tw_value;

  ppl_twiddle u_twiddle (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .table_i  (tw_table),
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
  int unsigned twiddle_values_checked = 0;
  int unsigned bfp_passes_checked = 0;
  int unsigned sat_groups = 0;
  int unsigned radix_seen[NumRadices];
  int unsigned clean_seen[NumRadices];
  int unsigned store_shift_seen[NumRadices][4];
  int unsigned extreme_seen[NumRadices][2];
  int unsigned masked_groups = 0;
  int unsigned winograd_store_clamps = 0;
  int unsigned shift_seen[25];

  task automatic butterfly_drive_idle();
    bf_valid = 1'b0;
    bf_lane_valid = '0;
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
        bit words_match = 1'b1;
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (expected.compared[lane] && bf_data_out[lane] != expected.words[lane]) begin
            words_match = 1'b0;
          end
        end
        check(words_match, $sformatf("butterfly words, side %0d", expected.side));
        if (!words_match && reported < 20) begin
          for (int lane = 0; lane < NumLanes; lane++) begin
            $display("  lane %0d got (%0d, %0d) expected (%0d, %0d)%s", lane,
                     $signed(bf_data_out[lane].i), $signed(bf_data_out[lane].q),
                     $signed(expected.words[lane].i), $signed(expected.words[lane].q),
                     expected.compared[lane] ? "" : " unused");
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

  function automatic logic signed [WordWidth-1:0] extreme_component();
    return $urandom_range(0, 1) != 0 ? WordWidth'(524287) : -WordWidth'(524288);
  endfunction

  // twiddles of one butterfly as a pass of the radix reads them
  function automatic void table_twiddles(ppl_radix_e radix, ref complex_t twiddle[NumTwiddlePorts]);
    /* verilator no_inline_task */
    int k;
    unique case (radix)
      Radix3: begin
        k = $urandom_range(0, 728);
        twiddle[0] = table_model(729, k);
        twiddle[1] = table_model(729, (2 * k) % 729);
      end
      Radix5: begin
        k = $urandom_range(0, 124);
        for (int m = 1; m < 5; m++) twiddle[m-1] = table_model(125, (m * k) % 125);
      end
      default: begin
        for (int port = 0; port < NumTwiddlePorts; port++) begin
          twiddle[port] = twiddle_model($urandom_range(0, 4095));
        end
      end
    endcase
  endfunction

  function automatic stimulus_t random_group();
    /* verilator no_inline_task */
    stimulus_t group;
    int style;
    int top;
    int pick;
    bit winograd;

    pick = $urandom_range(0, 9);
    if (pick == 0) group.radix = Radix2;
    else if (pick == 1) group.radix = Radix4;
    else if (pick < 5) group.radix = Radix8;
    else if (pick < 7) group.radix = Radix3;
    else group.radix = Radix5;
    winograd = group.radix == Radix3 || group.radix == Radix5;

    // mostly the shift that dynamic scaling would pick for the data, sometimes any
    top = $urandom_range(0, WordWidth - 1);
    unique case ($urandom_range(
        0, 9
    ))
      0, 1, 2: group.shift = $urandom_range(0, 24) - 17;
      3: group.shift = $urandom_range(0, 3) - 1;
      default: group.shift = top + 1 <= 17 ? top + 1 - 17 : top + 1 - 16;
    endcase
    group.store_shift = winograd ? $urandom_range(1, 3) : $urandom_range(0, 2);
    group.lane_valid = '1;
    group.extreme = -1;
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
      if (winograd && twiddle_style < 6) table_twiddles(group.radix, group.twiddle);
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

    // Winograd constant ties, exact legs at multiples of 2^10 make the products end in halves
    if (winograd && $urandom_range(0, 7) == 0) begin
      group.shift = 0;
      for (int port = 0; port < NumTwiddlePorts; port++) group.twiddle[port] = twiddle_model(0);
      for (int lane = 0; lane < NumLanes; lane++) begin
        group.data[lane].i = WordWidth'(longint'($urandom_range(0, 127)) - 64) <<< 10;
        group.data[lane].q = WordWidth'(longint'($urandom_range(0, 127)) - 64) <<< 10;
      end
    end

    // operands at the clamp limits of their shift
    if ($urandom_range(0, 7) == 0) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        group.data[lane].i = boundary_component(group.shift);
        group.data[lane].q = boundary_component(group.shift);
      end
    end

    // every component at the word limits, with shifts that clamp and shifts that do not
    if ($urandom_range(0, 11) == 0) begin
      group.shift = $urandom_range(0, 10) - 3;
      for (int lane = 0; lane < NumLanes; lane++) begin
        group.data[lane].i = extreme_component();
        group.data[lane].q = extreme_component();
      end
      if ($urandom_range(0, 1) != 0) begin
        for (int port = 0; port < NumTwiddlePorts; port++) group.twiddle[port] = random_twiddle(3);
      end
      group.extreme = group.shift >= 3 ? 1 : 0;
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

    // invalid lanes carry garbage at the word limits, whose clamps must not count
    if ($urandom_range(0, 4) == 0) begin
      group.lane_valid = NumLanes'($urandom);
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!group.lane_valid[lane]) begin
          group.data[lane].i = $urandom_range(0, 1) != 0 ? extreme_component() :
              WordWidth'($urandom);
          group.data[lane].q = $urandom_range(0, 1) != 0 ? extreme_component() :
              WordWidth'($urandom);
        end
      end
    end

    // unused lanes and ports of a Winograd pass carry garbage too
    if (winograd) begin
      logic [NumLanes-1:0] used = radix_lanes(group.radix);
      int ports = group.radix == Radix3 ? 2 : 4;
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (!used[lane]) begin
          group.data[lane].i = extreme_component();
          group.data[lane].q = WordWidth'($urandom);
        end
      end
      for (int port = ports; port < NumTwiddlePorts; port++) begin
        group.twiddle[port].re = longint'($urandom_range(0, 131071)) - 65536;
        group.twiddle[port].im = longint'($urandom_range(0, 131071)) - 65536;
      end
    end
    return group;
  endfunction

  task automatic butterfly_drive_random(int phase);
    int valid_percent;
    stimulus_t group;
    expected_t expected;
    int unsigned hidden;

    unique case (phase % 3)
      0: valid_percent = 100;
      1: valid_percent = 60;
      default: valid_percent = 15;
    endcase

    if ($urandom_range(0, 99) >= valid_percent) begin
      butterfly_drive_idle();
      bf_lane_valid = NumLanes'($urandom);
      for (int lane = 0; lane < NumLanes; lane++) begin
        bf_data[lane] = ppl_word_t'({$urandom, $urandom});
      end
      return;
    end

    group = random_group();
    bf_valid = 1'b1;
    bf_lane_valid = group.lane_valid;
    bf_radix = group.radix;
    bf_shift = ShiftWidth'(group.shift);
    bf_store_shift = 2'(group.store_shift);
    bf_data = group.data;
    for (int port = 0; port < NumTwiddlePorts; port++) begin
      bf_twiddle[port].re = TwiddleWidth'(group.twiddle[port].re);
      bf_twiddle[port].im = TwiddleWidth'(group.twiddle[port].im);
    end
    bf_side = $urandom;

    begin
      int unsigned clamps_before = store_clamps;
      butterfly_model(group.data, group.lane_valid, group.radix, group.shift, group.store_shift,
                      group.twiddle, expected.words, expected.sat, hidden);
      if (group.radix == Radix3 || group.radix == Radix5) begin
        winograd_store_clamps += store_clamps - clamps_before;
      end
    end
    expected.compared = radix_lanes(group.radix);
    expected.cycle = cycle;
    expected.side = bf_side;
    expected_queue.push_back(expected);
    hidden_events += hidden;
    if (hidden != 0 && group.lane_valid != '1) masked_groups++;
    if (group.extreme >= 0) extreme_seen[int'(group.radix)][group.extreme]++;
    radix_seen[int'(group.radix)]++;
    store_shift_seen[int'(group.radix)][group.store_shift]++;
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
    check(winograd_ties > 2000, $sformatf("Winograd constant ties %0d", winograd_ties));
    check(store_ties > 1000, $sformatf("store ties %0d", store_ties));
    check(operand_clamps > 1000, $sformatf("operand clamps %0d", operand_clamps));
    check(store_clamps > 1000, $sformatf("store clamps %0d", store_clamps));
    check(winograd_store_clamps > 1000, $sformatf("Winograd store clamps %0d", winograd_store_clamps
          ));
    check(operand_lifts > 50, $sformatf("operand lifts %0d", operand_lifts));
    check(operand_round_clamps > 50, $sformatf("operand round clamps %0d", operand_round_clamps));
    check(store_boundary_ties > 50, $sformatf("store boundary ties %0d", store_boundary_ties));
    check(masked_groups > 1000, $sformatf("groups with uncounted clamps %0d", masked_groups));
    for (int radix = 0; radix < NumRadices; radix++) begin
      bit winograd = radix == int'(Radix3) || radix == int'(Radix5);
      check(radix_seen[radix] > 1000, $sformatf("radix %0d groups %0d", radix, radix_seen[radix]));
      check(clean_seen[radix] > 1000, $sformatf(
            "radix %0d clean groups %0d", radix, clean_seen[radix]));
      for (int extreme = 0; extreme < 2; extreme++) begin
        check(extreme_seen[radix][extreme] > 100, $sformatf(
              "radix %0d extreme groups %0d, shift class %0d",
              radix,
              extreme_seen[radix][extreme],
              extreme
              ));
      end
      for (
          int store_shift = winograd ? 1 : 0; store_shift <= (winograd ? 3 : 2); store_shift++
      ) begin
        check(store_shift_seen[radix][store_shift] > 1000, $sformatf(
              "radix %0d store shift %0d groups %0d",
              radix,
              store_shift,
              store_shift_seen[radix][store_shift]
              ));
      end
    end
    for (int shift = 0; shift < 25; shift++) begin
      check(shift_seen[shift] > 100, $sformatf("shift %0d groups %0d", shift - 17, shift_seen[shift]
            ));
    end
    $display("butterfly: %0d groups checked, %0d with saturation", butterfly_groups_checked,
             sat_groups);
    $display("butterfly ties: operand %0d, product %0d, rotation %0d, Winograd %0d, store %0d",
             operand_ties, product_ties, rotation_ties, winograd_ties, store_ties);
    $display("butterfly clamps: operand %0d, store %0d, Winograd store %0d", operand_clamps,
             store_clamps, winograd_store_clamps);
    $display("butterfly limits: operand lifts %0d, operand round clamps %0d, store ties %0d",
             operand_lifts, operand_round_clamps, store_boundary_ties);
    $display("butterfly lanes: %0d groups with uncounted clamps, %0d events uncounted",
             masked_groups, hidden_events);
  endtask

  // twiddle test, every entry of each table on every port that serves it
  // The tables take turns at random, so a table change between consecutive indices is
  // covered as well.

  task automatic run_twiddle();
    int points[3] = '{4096, 729, 125};
    int ports[3] = '{NumTwiddlePorts, 2, 4};
    int spread[3] = '{587, 101, 23};
    int position[3] = '{0, 0, 0};
    int unsigned checked[3] = '{0, 0, 0};
    int table_history[2];
    int index_history[2][NumTwiddlePorts];
    bit valid_history[2] = '{1'b0, 1'b0};
    while (position[0] < points[0] || position[1] < points[1] || position[2] < points[2] ||
           valid_history[0] || valid_history[1]) begin
      int pick;
      @(negedge clk);
      cycle++;
      if (valid_history[1]) begin
        int unsigned table_index = table_history[1];
        for (int port = 0; port < ports[table_index]; port++) begin
          complex_t expected = table_model(points[table_index], index_history[1][port]);
          longint   re = longint'($signed(tw_value[port].re));
          longint   im = longint'($signed(tw_value[port].im));
          check(re == expected.re && im == expected.im, $sformatf(
                "twiddle table %0d port %0d index %0d got (%0d, %0d) expected (%0d, %0d)",
                points[table_index],
                port,
                index_history[1][port],
                re,
                im,
                expected.re,
                expected.im
                ));
          checked[table_index]++;
          twiddle_values_checked++;
        end
      end
      index_history[1] = index_history[0];
      table_history[1] = table_history[0];
      valid_history[1] = valid_history[0];

      // next table with entries left, garbage on the ports it does not serve
      valid_history[0] = 1'b0;
      for (int attempt = 0; attempt < 8 && !valid_history[0]; attempt++) begin
        pick = $urandom_range(0, 2);
        if (position[pick] < points[pick]) valid_history[0] = 1'b1;
      end
      for (int candidate = 0; candidate < 3 && !valid_history[0]; candidate++) begin
        if (position[candidate] < points[candidate]) begin
          pick = candidate;
          valid_history[0] = 1'b1;
        end
      end
      if (valid_history[0]) begin
        table_history[0] = pick;
        tw_table = ppl_table_e'(pick);
        for (int port = 0; port < NumTwiddlePorts; port++) begin
          if (port < ports[pick]) begin
            index_history[0][port] = (position[pick] + port * spread[pick]) % points[pick];
          end else begin
            index_history[0][port] = $urandom_range(0, points[pick] - 1);
          end
          tw_index[port] = TwiddleIndexWidth'(index_history[0][port]);
        end
        position[pick]++;
      end else begin
        tw_table = Table4096;
        tw_index = '0;
      end
    end
    for (int table_index = 0; table_index < 3; table_index++) begin
      check(checked[table_index] == points[table_index] * ports[table_index], $sformatf(
            "twiddle table %0d values checked %0d", points[table_index], checked[table_index]));
    end
    $display("twiddle: %0d, %0d and %0d values checked", checked[0], checked[1], checked[2]);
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
        check(int'(bfp_shift) == pending_shift, $sformatf(
              "bfp shift %0d expected %0d from peak %0h", bfp_shift, pending_shift, pending_peak));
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
      check(int'(bfp_shift) == pending_shift, "bfp final shift");
      passes++;
    end
    bfp_valid = 1'b0;
    bfp_last  = 1'b0;
    check(passes > 2000, $sformatf("bfp passes %0d", passes));
    bfp_passes_checked = passes;
    $display("bfp: %0d passes checked", passes);
  endtask

  initial begin
    process::self().srandom(Seed);
    butterfly_drive_idle();
    tw_table = Table4096;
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

    // the summary is printed here only, so a finish from anywhere else leaves none
    $display(
        "datapath: %0d butterfly groups checked (%0d planned), %0d twiddle values checked (%0d planned), %0d bfp passes checked (%0d planned)",
        butterfly_groups_checked, ButterflyGroupsPlanned, twiddle_values_checked,
        TwiddleValuesPlanned, bfp_passes_checked, BfpPassesPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "datapath test failed");
    $finish;
  end

endmodule
