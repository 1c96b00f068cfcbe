module ppl_addr_gen
  import ppl_pkg::*;
#(
    // every unit takes the configuration, this one needs none of it
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_cfg_t Cfg = DefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic      clk_i,
    // disable iff of the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      start_i,
    // only the size and the addressing fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t plan_i,
    input  ppl_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      busy_o,

    // one lane group a cycle
    output logic                                              valid_o,
    input  logic                                              ready_i,
    output logic [       NumLanes-1:0][       IndexWidth-1:0] index_o,
    output logic [       NumLanes-1:0][        BankWidth-1:0] odd_sum_o,
    output logic [       NumLanes-1:0]                        lane_valid_o,
    output logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddle_o,
    output logic                                              last_o
);

  localparam int unsigned OddDigits = MaxDigits3 + MaxDigits5;
  localparam int unsigned Group5Start = MaxDigits3;
  localparam int unsigned DigitIndexWidth = $clog2(OddDigits);
  localparam int unsigned PairedN2Log2 = 2;
  localparam logic [NumLanes-1:0] Radix3Lanes = {NumLanes{1'b1}} >> 2;
  localparam logic [NumLanes-1:0] Radix5Lanes = {NumLanes{1'b1}} >> 3;
  localparam logic [NumLanes-1:0] UpperHalf = {NumLanes{1'b1}} << NumLanes / 2;

  typedef enum logic [1:0] {
    KindOctet,
    KindRadix8,
    KindRadix3,
    KindRadix5
  } kind_e;

  typedef struct packed {
    logic [MaxDigits5-1:0][Digit5Width-1:0] five;
    logic [MaxDigits3-1:0][Digit3Width-1:0] three;
  } odd_digits_t;

  typedef logic [PassDigitWidth-1:0] pass_digit_t;

  typedef struct packed {
    odd_digits_t          digits;
    logic [BankWidth-1:0] delta;
    logic [OddDigits:0]   carry;
  } odd_step_t;

  typedef logic [NumLanes-1:0][IndexWidth-1:0] lane_index_t;
  typedef logic [NumLanes-1:0][BankWidth-1:0] lane_sum_t;
  typedef logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddles_t;

  typedef struct packed {
    kind_e                 kind;
    logic                  paired;
    logic [IndexWidth-1:0] free_mask;
    logic [IndexWidth-1:0] offset_mask;
    logic [IndexWidth-1:0] odd_step;
    logic [IndexWidth-1:0] skip_step;
    logic [OddDigits-1:0]  fixed;
    logic [OddDigits-1:0]  butterfly;
    logic [OddDigits-1:0]  group_start;
    lane_index_t           lane_offset;
    lane_sum_t             lane_sum;
    logic [NumLanes-1:0]   lane_mask;
    twiddles_t             twiddle_step;
  } pass_cfg_t;

  // one or two increments of the odd-group digits
  // Fixed positions (unused digits and the butterfly digit, held at zero) pass the carry
  // on unchanged. A double step adds 2 at the lowest free digit. Every wrapped base-3 digit
  // lowers the digit sum by 2 and every wrapped base-5 digit by 4, so a double step still
  // changes the sum by one delta.
  function automatic odd_step_t odd_increment(input odd_digits_t digits,
                                              input logic [OddDigits-1:0] fixed,
                                              input logic carry_in, input logic twice);
    odd_step_t result;
    logic at_max;
    logic lowest;
    logic [Digit3Width-1:0] step3;
    logic [Digit3Width-1:0] back3;
    logic [Digit5Width-1:0] step5;
    logic [Digit5Width-1:0] back5;
    logic [BankWidth-1:0] lowered;

    result = '0;
    result.digits = digits;
    result.carry[0] = carry_in;
    lowest = 1'b1;
    lowered = '0;

    for (int i = 0; i < MaxDigits3; i++) begin
      step3 = (lowest && twice) ? Digit3Width'(2) : Digit3Width'(1);
      back3 = (lowest && twice) ? Digit3Width'(1) : Digit3Width'(2);
      at_max = fixed[i] || digits.three[i] >= back3;
      result.carry[i+1] = result.carry[i] && at_max;
      if (result.carry[i] && !fixed[i]) begin
        result.digits.three[i] = at_max ? digits.three[i] - back3 : digits.three[i] + step3;
        if (at_max) begin
          lowered = lowered + BankWidth'(2);
        end
      end
      if (!fixed[i]) begin
        lowest = 1'b0;
      end
    end

    for (int i = 0; i < MaxDigits5; i++) begin
      step5 = (lowest && twice) ? Digit5Width'(2) : Digit5Width'(1);
      back5 = (lowest && twice) ? Digit5Width'(3) : Digit5Width'(4);
      at_max = fixed[Group5Start+i] || digits.five[i] >= back5;
      result.carry[Group5Start+i+1] = result.carry[Group5Start+i] && at_max;
      if (result.carry[Group5Start+i] && !fixed[Group5Start+i]) begin
        result.digits.five[i] = at_max ? digits.five[i] - back5 : digits.five[i] + step5;
        if (at_max) begin
          lowered = lowered + BankWidth'(4);
        end
      end
      if (!fixed[Group5Start+i]) begin
        lowest = 1'b0;
      end
    end

    result.delta = carry_in ? (twice ? BankWidth'(2) : BankWidth'(1)) - lowered : '0;
    return result;
  endfunction

  // twiddle steps by digit, m * 729 / L and m * 125 / L
  function automatic logic [TwiddleIndexWidth-1:0] third_step(input pass_digit_t digit);
    unique case (digit)
      pass_digit_t'(0): return TwiddleIndexWidth'(243);
      pass_digit_t'(1): return TwiddleIndexWidth'(81);
      pass_digit_t'(2): return TwiddleIndexWidth'(27);
      pass_digit_t'(3): return TwiddleIndexWidth'(9);
      pass_digit_t'(4): return TwiddleIndexWidth'(3);
      default: return TwiddleIndexWidth'(1);
    endcase
  endfunction

  function automatic logic [TwiddleIndexWidth-1:0] fifth_step(input pass_digit_t digit,
                                                              input int unsigned leg);
    unique case (digit)
      pass_digit_t'(0): return TwiddleIndexWidth'(25 * leg);
      pass_digit_t'(1): return TwiddleIndexWidth'(5 * leg);
      default: return TwiddleIndexWidth'(leg);
    endcase
  endfunction

  // pass constants
  pass_cfg_t                  cfg;
  pass_cfg_t                  cfg_q;
  logic      [IndexWidth-1:0] n2_mask;
  logic      [IndexWidth-1:0] group2;
  logic      [IndexWidth-1:0] half;
  logic      [IndexWidth-1:0] place;
  logic      [IndexWidth-1:0] place_twice;
  logic      [IndexWidth-1:0] place_thrice;
  logic      [IndexWidth-1:0] span_mask;

  always_comb begin
    for (int i = 0; i < IndexWidth; i++) begin
      n2_mask[i]   = i < int'(plan_i.n2_log2);
      span_mask[i] = i < int'(pass_i.span_log2);
    end
    group2 = IndexWidth'(1) << plan_i.n2_log2;
    half   = IndexWidth'(1) << (plan_i.first_log2 - 1'b1);

    place  = '0;
    if (pass_i.radix == Radix3 && int'(pass_i.digit) < MaxDigits3) begin
      place = plan_i.place3[pass_i.digit];
    end else if (pass_i.radix == Radix5 && int'(pass_i.digit) < MaxDigits5) begin
      place = plan_i.place5[pass_i.digit];
    end
    place_twice  = place << 1;
    place_thrice = place_twice + place;
  end

  // A carry into the butterfly digit skips it, so the odd part then steps by
  // N2 + (r - 1) * place. N2 and that multiple of the place share no set bit, so an OR adds them.
  always_comb begin
    cfg = '0;
    cfg.odd_step = group2;
    cfg.skip_step = group2;
    cfg.lane_mask = '1;

    for (int i = 0; i < MaxDigits3; i++) begin
      cfg.fixed[i] = i >= int'(plan_i.p3);
    end
    for (int i = 0; i < MaxDigits5; i++) begin
      cfg.fixed[Group5Start+i] = i >= int'(plan_i.p5);
    end

    unique case (pass_i.radix)
      Radix3: begin
        cfg.kind = KindRadix3;
        cfg.free_mask = n2_mask & ~half;
        cfg.skip_step = group2 | place_twice;
        cfg.fixed[DigitIndexWidth'(pass_i.digit)] = 1'b1;
        cfg.butterfly[DigitIndexWidth'(pass_i.digit)] = 1'b1;
        cfg.group_start[0] = 1'b1;
        for (int m = 0; m < 3; m++) begin
          cfg.lane_sum[m]   = BankWidth'(m);
          cfg.lane_sum[m+3] = BankWidth'(m);
        end
        cfg.lane_offset[1] = place;
        cfg.lane_offset[2] = place_twice;
        cfg.lane_offset[3] = half;
        cfg.lane_offset[4] = place | half;
        cfg.lane_offset[5] = place_twice | half;
        cfg.lane_mask = Radix3Lanes;
        cfg.twiddle_step[0] = third_step(pass_i.digit);
        cfg.twiddle_step[1] = third_step(pass_i.digit) << 1;
      end
      Radix5: begin
        cfg.kind = KindRadix5;
        cfg.free_mask = n2_mask;
        cfg.skip_step = group2 | (place << 2);
        cfg.fixed[Group5Start+int'(pass_i.digit)] = 1'b1;
        cfg.butterfly[Group5Start+int'(pass_i.digit)] = 1'b1;
        cfg.group_start[Group5Start] = 1'b1;
        for (int m = 0; m < 5; m++) begin
          cfg.lane_sum[m] = BankWidth'(m);
        end
        cfg.lane_offset[1] = place;
        cfg.lane_offset[2] = place_twice;
        cfg.lane_offset[3] = place_thrice;
        cfg.lane_offset[4] = place << 2;
        cfg.lane_mask = Radix5Lanes;
        for (int m = 1; m <= 4; m++) begin
          cfg.twiddle_step[m-1] = fifth_step(pass_i.digit, m);
        end
      end
      default: begin
        if (pass_i.span_log2 == '0) begin
          // an N2 = 4 octet holds two t2 blocks, so the odd digits advance twice a group
          cfg.kind = KindOctet;
          cfg.free_mask = n2_mask & ~IndexWidth'(NumLanes - 1);
          cfg.paired = int'(plan_i.n2_log2) == PairedN2Log2;
          cfg.odd_step = cfg.paired ? group2 << 1 : group2;
          for (int l = 0; l < NumLanes; l++) begin
            cfg.lane_offset[l] = IndexWidth'(l);
          end
        end else begin
          cfg.kind = KindRadix8;
          cfg.free_mask = n2_mask & ~(IndexWidth'(NumLanes - 1) << pass_i.span_log2);
          cfg.offset_mask = span_mask;
          for (int l = 0; l < NumLanes; l++) begin
            cfg.lane_offset[l] = IndexWidth'(l) << pass_i.span_log2;
          end
          for (int m = 1; m <= NumTwiddlePorts; m++) begin
            cfg.twiddle_step[m-1] = TwiddleIndexWidth'(m) << pass_i.twiddle_shift;
          end
        end
      end
    endcase
  end

  // control
  logic start;
  logic busy_q;
  logic pending_q;
  logic valid_q;
  logic last_q;
  logic load;
  logic taken;
  logic final_group;

  assign start = start_i && !busy_q;
  assign taken = valid_q && ready_i;
  assign load  = pending_q && (!valid_q || ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q    <= 1'b0;
      pending_q <= 1'b0;
      valid_q   <= 1'b0;
      last_q    <= 1'b0;
    end else if (start) begin
      busy_q    <= 1'b1;
      pending_q <= 1'b1;
      valid_q   <= 1'b0;
      last_q    <= 1'b0;
    end else begin
      if (load) begin
        valid_q   <= 1'b1;
        pending_q <= !final_group;
        last_q    <= final_group;
      end else if (taken) begin
        valid_q <= 1'b0;
      end
      if (taken && last_q) begin
        busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfg_q <= '0;
    end else if (start) begin
      cfg_q <= cfg;
    end
  end

  // next group
  // The state always describes the group that loads next. Its storage index is the
  // 2-group part from a masked counter OR the odd part, a multiple of N2.
  logic        [IndexWidth-1:0] low_q;
  logic        [IndexWidth-1:0] odd_q;
  odd_digits_t                  digits_q;
  logic        [ BankWidth-1:0] sum_q;
  twiddles_t                    twiddle_acc_q;

  logic        [IndexWidth-1:0] low_filled;
  logic        [IndexWidth-1:0] low_next;
  logic                         low_carry;
  // the first increment gives the carries and the upper-half sum, the advance the next digits
  /* verilator lint_off UNUSEDSIGNAL */
  odd_step_t                    first_step;
  odd_step_t                    advance;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         skip;
  logic                         offset_advance;
  logic                         offset_restart;
  logic        [IndexWidth-1:0] base;

  assign low_filled = low_q | ~cfg_q.free_mask;
  assign low_carry = &low_filled;
  assign low_next = (low_filled + 1'b1) & cfg_q.free_mask;

  assign first_step = odd_increment(digits_q, cfg_q.fixed, low_carry, 1'b0);
  assign advance = odd_increment(digits_q, cfg_q.fixed, low_carry, cfg_q.paired);
  assign final_group = first_step.carry[OddDigits];
  assign skip = |(first_step.carry[OddDigits-1:0] & cfg_q.butterfly);

  always_comb begin
    unique case (cfg_q.kind)
      KindRadix8: begin
        offset_advance = 1'b1;
        offset_restart = &(low_q | ~cfg_q.offset_mask);
      end
      KindRadix3, KindRadix5: begin
        offset_advance = |(first_step.carry[OddDigits-1:0] & cfg_q.group_start);
        offset_restart = skip;
      end
      default: begin
        offset_advance = 1'b0;
        offset_restart = 1'b1;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_q         <= '0;
      odd_q         <= '0;
      digits_q      <= '0;
      sum_q         <= '0;
      twiddle_acc_q <= '0;
    end else if (start) begin
      low_q         <= '0;
      odd_q         <= '0;
      digits_q      <= '0;
      sum_q         <= '0;
      twiddle_acc_q <= '0;
    end else if (load && !final_group) begin
      low_q    <= low_next;
      digits_q <= advance.digits;
      sum_q    <= sum_q + advance.delta;
      if (low_carry) begin
        odd_q <= odd_q + (skip ? cfg_q.skip_step : cfg_q.odd_step);
      end
      for (int p = 0; p < NumTwiddlePorts; p++) begin
        if (offset_restart) begin
          twiddle_acc_q[p] <= '0;
        end else if (offset_advance) begin
          twiddle_acc_q[p] <= twiddle_acc_q[p] + cfg_q.twiddle_step[p];
        end
      end
    end
  end

  // output registers
  lane_index_t                index_q;
  lane_sum_t                  odd_sum_q;
  logic        [NumLanes-1:0] lane_valid_q;
  twiddles_t                  twiddle_q;

  assign base = low_q | odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      index_q      <= '0;
      odd_sum_q    <= '0;
      lane_valid_q <= '0;
      twiddle_q    <= '0;
    end else if (load) begin
      for (int l = 0; l < NumLanes; l++) begin
        index_q[l] <= base + cfg_q.lane_offset[l];
        if (cfg_q.paired && l >= NumLanes / 2) begin
          odd_sum_q[l] <= sum_q + first_step.delta;
        end else begin
          odd_sum_q[l] <= sum_q + cfg_q.lane_sum[l];
        end
      end
      lane_valid_q <= cfg_q.lane_mask & ~((cfg_q.paired && final_group) ? UpperHalf : '0);
      twiddle_q    <= twiddle_acc_q;
    end
  end

  assign busy_o       = busy_q;
  assign valid_o      = valid_q;
  assign last_o       = last_q;
  assign index_o      = index_q;
  assign odd_sum_o    = odd_sum_q;
  assign lane_valid_o = lane_valid_q;
  assign twiddle_o    = twiddle_q;

`ifndef SYNTHESIS
  function automatic logic digits_in_range(input odd_digits_t digits);
    logic in_range;
    in_range = 1'b1;
    for (int i = 0; i < MaxDigits3; i++) begin
      in_range = in_range && digits.three[i] < Digit3Width'(3);
    end
    for (int i = 0; i < MaxDigits5; i++) begin
      in_range = in_range && digits.five[i] < Digit5Width'(5);
    end
    return in_range;
  endfunction

  function automatic logic [BankWidth-1:0] digit_sum(input odd_digits_t digits);
    logic [BankWidth-1:0] sum;
    sum = '0;
    for (int i = 0; i < MaxDigits3; i++) begin
      sum = sum + BankWidth'(digits.three[i]);
    end
    for (int i = 0; i < MaxDigits5; i++) begin
      sum = sum + BankWidth'(digits.five[i]);
    end
    return sum;
  endfunction

  function automatic logic [OddDigits-1:0] digit_flags(input odd_digits_t digits);
    logic [OddDigits-1:0] flags;
    for (int i = 0; i < MaxDigits3; i++) begin
      flags[i] = digits.three[i] != '0;
    end
    for (int i = 0; i < MaxDigits5; i++) begin
      flags[Group5Start+i] = digits.five[i] != '0;
    end
    return flags;
  endfunction

  logic stalled;
  logic [OddDigits-1:0] fixed_nonzero;

  assign stalled = valid_o && !ready_i;
  assign fixed_nonzero = digit_flags(digits_q);

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> valid_o);

  a_index_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(index_o));

  a_odd_sum_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(odd_sum_o));

  a_lanes_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(lane_valid_o));

  a_twiddle_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(twiddle_o));

  a_last_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(last_o));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_valid_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> busy_o);

  a_short_radix_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && (pass_i.radix == Radix2 || pass_i.radix == Radix4) |-> pass_i.span_log2 == '0);

  a_digit_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && pass_i.radix == Radix3 |-> int'(pass_i.digit) < int'(plan_i.p3));

  a_digit5_used :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && pass_i.radix == Radix5 |-> int'(pass_i.digit) < int'(plan_i.p5));

  a_span_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && pass_i.radix == Radix8 |-> int'(pass_i.span_log2) + BankWidth <= int'(plan_i.n2_log2));

  a_first_lane_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> lane_valid_o[0]);

  a_last_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && ready_i && last_o |=> !busy_o);

  a_no_group_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && last_o |-> !pending_q);

  a_pending_busy :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> busy_q);

  a_digits_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) digits_in_range(digits_q));

  a_fixed_digits_zero :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (fixed_nonzero & cfg_q.fixed) == '0);

  a_sum_tracks_digits :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sum_q == digit_sum(digits_q));

  a_low_in_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (low_q & ~cfg_q.free_mask) == '0);

  a_odd_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (odd_q & cfg_q.free_mask) == '0);
`endif

endmodule
