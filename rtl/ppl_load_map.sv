module ppl_load_map
  import ppl_pkg::*;
#(
    parameter int unsigned Contexts = 2,
    parameter int unsigned ContextWidth = 1,
    parameter type payload_t = logic
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    // only the size fields of the plans are read
    /* verilator lint_off UNUSEDSIGNAL */
    input ppl_plan_t [Contexts-1:0] plans_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic      [Contexts-1:0] clear_i,

    input logic                        beat_valid_i,
    input logic     [ContextWidth-1:0] beat_ctx_i,
    input payload_t                    beat_payload_i,

    output logic                                         valid_o,
    output logic     [ContextWidth-1:0]                  ctx_o,
    output payload_t                                     payload_o,
    output logic     [ BeatSamples-1:0][  BankWidth-1:0] bank_o,
    output logic     [ BeatSamples-1:0][OffsetWidth-1:0] offset_o
);

  localparam int unsigned Terms = 1 + MaxDigits3 + MaxDigits5;
  localparam int unsigned Level1 = Terms / 2;
  localparam int unsigned Level2 = 3;
  localparam int unsigned Level3 = 2;
  localparam int unsigned Multiples5 = 4;
  localparam int unsigned Count3Width = $bits(plans_i[0].p3);
  localparam int unsigned Count5Width = $bits(plans_i[0].p5);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef ppl_digits3_t digits3_t;
  typedef ppl_digits5_t digits5_t;

  // lane j adds j * c_g to the beat base, the beat base advances by 4 * c_g
  typedef struct packed {
    index_t mask2;
    logic [Count3Width-1:0] p3;
    logic [Count5Width-1:0] p5;
    index_t [BeatSamples-1:0] lane_step2;
    digits3_t [BeatSamples-1:0] lane_step3;
    digits5_t [BeatSamples-1:0] lane_step5;
    index_t beat_step2;
    digits3_t beat_step3;
    digits5_t beat_step5;
    index_t [MaxDigits3-1:0] place3;
    index_t [MaxDigits5-1:0][Multiples5-1:0] place5;
  } constants_t;

  // terms left after one level of pairwise adds
  function automatic int unsigned pairs(int unsigned count);
    return (count + 1) / 2;
  endfunction

  // the odd digit sum is only needed mod 8, it is reduced over four stages
  localparam int unsigned OddTerms = MaxDigits3 + MaxDigits5;
  localparam int unsigned Odd1 = pairs(OddTerms);
  localparam int unsigned Odd2 = pairs(Odd1);
  localparam int unsigned Odd3 = pairs(Odd2);

  // times 3 is a shift by one base-3 digit
  function automatic digits3_t times3(digits3_t a, logic [Count3Width-1:0] count);
    digits3_t product;
    product = '0;
    for (int i = 1; i < MaxDigits3; i++) begin
      if (Count3Width'(i) < count) begin
        product[i] = a[i-1];
      end
    end
    return product;
  endfunction

  function automatic index_t digit_term3(logic [Digit3Width-1:0] digit, index_t place);
    unique case (digit)
      Digit3Width'(1): return place;
      Digit3Width'(2): return place << 1;
      default: return '0;
    endcase
  endfunction

  function automatic index_t digit_term5(logic [Digit5Width-1:0] digit,
                                         index_t [Multiples5-1:0] place);
    unique case (digit)
      Digit5Width'(1): return place[0];
      Digit5Width'(2): return place[1];
      Digit5Width'(3): return place[2];
      Digit5Width'(4): return place[3];
      default: return '0;
    endcase
  endfunction

  // per-context constants
  // They settle two cycles after the plan is written. No beat of a job can arrive sooner than
  // three cycles after its allocation, because the claim and the read request come first.
  constants_t [Contexts-1:0] setup_q;
  constants_t [Contexts-1:0] constants_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_constants
    // only the size fields of the plan are read
    /* verilator lint_off UNUSEDSIGNAL */
    ppl_plan_t  plan;
    /* verilator lint_on UNUSEDSIGNAL */
    constants_t setup;
    constants_t finish;

    assign plan = plans_i[c];

    always_comb begin
      setup = '0;
      setup.p3 = plan.p3;
      setup.p5 = plan.p5;
      for (int position = 0; position < IndexWidth; position++) begin
        setup.mask2[position] = position < 32'(plan.n2_log2);
      end

      setup.lane_step2[1] = plan.c2;
      setup.lane_step2[2] = (plan.c2 << 1) & setup.mask2;
      setup.lane_step2[3] = (plan.c2 + (plan.c2 << 1)) & setup.mask2;
      setup.beat_step2 = (plan.c2 << 2) & setup.mask2;

      setup.lane_step3[1] = plan.c3;
      setup.lane_step3[2] = add_digits3(plan.c3, plan.c3, plan.p3);
      setup.lane_step3[3] = times3(plan.c3, plan.p3);
      setup.beat_step3 = add_digits3(times3(plan.c3, plan.p3), plan.c3, plan.p3);

      setup.lane_step5[1] = plan.c5;
      setup.lane_step5[2] = add_digits5(plan.c5, plan.c5, plan.p5);

      // weight of digit i of n3 is place3[p3 - 1 - i]
      for (int i = 0; i < MaxDigits3; i++) begin
        for (int k = 0; k < MaxDigits3; k++) begin
          if (i + k + 1 == 32'(plan.p3)) begin
            setup.place3[i] = plan.place3[k];
          end
        end
      end
      for (int i = 0; i < MaxDigits5; i++) begin
        for (int k = 0; k < MaxDigits5; k++) begin
          if (i + k + 1 == 32'(plan.p5)) begin
            setup.place5[i][0] = plan.place5[k];
            setup.place5[i][1] = plan.place5[k] << 1;
            setup.place5[i][3] = plan.place5[k] << 2;
          end
        end
      end
    end

    always_comb begin
      finish = setup_q[c];
      finish.lane_step5[3] =
          add_digits5(setup_q[c].lane_step5[2], setup_q[c].lane_step5[1], setup_q[c].p5);
      finish.beat_step5 =
          add_digits5(setup_q[c].lane_step5[2], setup_q[c].lane_step5[2], setup_q[c].p5);
      for (int i = 0; i < MaxDigits5; i++) begin
        finish.place5[i][2] = setup_q[c].place5[i][0] + setup_q[c].place5[i][1];
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        setup_q[c]     <= '0;
        constants_q[c] <= '0;
      end else begin
        setup_q[c]     <= setup;
        constants_q[c] <= finish;
      end
    end
  end

  // beat base per context, the indices of sample 4b
  index_t   [Contexts-1:0] base2_q;
  digits3_t [Contexts-1:0] base3_q;
  digits5_t [Contexts-1:0] base5_q;

  for (genvar c = 0; c < Contexts; c++) begin : g_base
    logic advance;

    assign advance = beat_valid_i && (beat_ctx_i == ContextWidth'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        base2_q[c] <= '0;
        base3_q[c] <= '0;
        base5_q[c] <= '0;
      end else if (clear_i[c]) begin
        base2_q[c] <= '0;
        base3_q[c] <= '0;
        base5_q[c] <= '0;
      end else if (advance) begin
        base2_q[c] <= (base2_q[c] + constants_q[c].beat_step2) & constants_q[c].mask2;
        base3_q[c] <= add_digits3(base3_q[c], constants_q[c].beat_step3, constants_q[c].p3);
        base5_q[c] <= add_digits5(base5_q[c], constants_q[c].beat_step5, constants_q[c].p5);
      end
    end
  end

  // stage 1, digits of each lane and the 2-group beat base
  // The 3- and 5-group lane adds are done here rather than in stage 2 to leave four stages for
  // the odd digit sum ahead of the bank map.
  /* verilator lint_off UNUSEDSIGNAL */
  constants_t                                  beat_constants;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                        s1_valid_q;
  logic       [ContextWidth-1:0]               s1_ctx_q;
  payload_t                                    s1_payload_q;
  index_t                                      s1_base2_q;
  digits3_t   [ BeatSamples-1:0]               s1_n3_q;
  digits5_t   [ BeatSamples-1:0]               s1_n5_q;
  bank_t      [ BeatSamples-1:0][OddTerms-1:0] s1_odd;

  assign beat_constants = constants_q[beat_ctx_i];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= beat_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_ctx_q     <= '0;
      s1_payload_q <= '0;
      s1_base2_q   <= '0;
      s1_n3_q      <= '0;
      s1_n5_q      <= '0;
    end else if (beat_valid_i) begin
      s1_ctx_q     <= beat_ctx_i;
      s1_payload_q <= beat_payload_i;
      s1_base2_q   <= base2_q[beat_ctx_i];
      for (int j = 0; j < BeatSamples; j++) begin
        s1_n3_q[j] <= add_digits3(
            base3_q[beat_ctx_i], beat_constants.lane_step3[j], beat_constants.p3
        );
        s1_n5_q[j] <= add_digits5(
            base5_q[beat_ctx_i], beat_constants.lane_step5[j], beat_constants.p5
        );
      end
    end
  end

  // odd digits as terms of the digit sum
  always_comb begin
    for (int j = 0; j < BeatSamples; j++) begin
      for (int i = 0; i < MaxDigits3; i++) begin
        s1_odd[j][i] = bank_t'(s1_n3_q[j][i]);
      end
      for (int i = 0; i < MaxDigits5; i++) begin
        s1_odd[j][MaxDigits3+i] = bank_t'(s1_n5_q[j][i]);
      end
    end
  end

  // stage 2, 2-group indices and the first level of the digit sum
  // each stage reads only its own fields of the constants
  /* verilator lint_off UNUSEDSIGNAL */
  constants_t                              s1_constants;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                                    s2_valid_q;
  logic       [ContextWidth-1:0]           s2_ctx_q;
  payload_t                                s2_payload_q;
  index_t     [ BeatSamples-1:0]           s2_n2_q;
  digits3_t   [ BeatSamples-1:0]           s2_n3_q;
  digits5_t   [ BeatSamples-1:0]           s2_n5_q;
  bank_t      [ BeatSamples-1:0][Odd1-1:0] s2_odd_q;

  assign s1_constants = constants_q[s1_ctx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_ctx_q     <= '0;
      s2_payload_q <= '0;
      s2_n2_q      <= '0;
      s2_n3_q      <= '0;
      s2_n5_q      <= '0;
      s2_odd_q     <= '0;
    end else if (s1_valid_q) begin
      s2_ctx_q     <= s1_ctx_q;
      s2_payload_q <= s1_payload_q;
      s2_n3_q      <= s1_n3_q;
      s2_n5_q      <= s1_n5_q;
      for (int j = 0; j < BeatSamples; j++) begin
        s2_n2_q[j] <= (s1_base2_q + s1_constants.lane_step2[j]) & s1_constants.mask2;
        for (int k = 0; k < Odd1; k++) begin
          if (2 * k + 1 < OddTerms) begin
            s2_odd_q[j][k] <= s1_odd[j][2*k] + s1_odd[j][2*k+1];
          end else begin
            s2_odd_q[j][k] <= s1_odd[j][2*k];
          end
        end
      end
    end
  end

  // stage 3, 2-group reversal, digit terms and the first level of the index sum
  /* verilator lint_off UNUSEDSIGNAL */
  constants_t s2_constants;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t [BeatSamples-1:0] s2_t2;
  index_t [BeatSamples-1:0][Terms-1:0] s2_term;

  logic s3_valid_q;
  logic [ContextWidth-1:0] s3_ctx_q;
  payload_t s3_payload_q;
  index_t [BeatSamples-1:0] s3_t2_q;
  index_t [BeatSamples-1:0][Level1-1:0] s3_sum_q;
  bank_t [BeatSamples-1:0][Odd2-1:0] s3_odd_q;

  assign s2_constants = constants_q[s2_ctx_q];

  for (genvar j = 0; j < BeatSamples; j++) begin : g_reverse
    ppl_digit_reverse u_digit_reverse (
        .plan_i  (plans_i[s2_ctx_q]),
        .sample_i(s2_n2_q[j]),
        .index_o (s2_t2[j])
    );
  end

  always_comb begin
    for (int j = 0; j < BeatSamples; j++) begin
      s2_term[j][0] = s2_t2[j];
      for (int i = 0; i < MaxDigits3; i++) begin
        s2_term[j][1+i] = digit_term3(s2_n3_q[j][i], s2_constants.place3[i]);
      end
      for (int i = 0; i < MaxDigits5; i++) begin
        s2_term[j][1+MaxDigits3+i] = digit_term5(s2_n5_q[j][i], s2_constants.place5[i]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_ctx_q     <= '0;
      s3_payload_q <= '0;
      s3_t2_q      <= '0;
      s3_sum_q     <= '0;
      s3_odd_q     <= '0;
    end else if (s2_valid_q) begin
      s3_ctx_q     <= s2_ctx_q;
      s3_payload_q <= s2_payload_q;
      s3_t2_q      <= s2_t2;
      for (int j = 0; j < BeatSamples; j++) begin
        for (int k = 0; k < Level1; k++) begin
          s3_sum_q[j][k] <= s2_term[j][2*k] + s2_term[j][2*k+1];
        end
        for (int k = 0; k < Odd2; k++) begin
          if (2 * k + 1 < Odd1) begin
            s3_odd_q[j][k] <= s2_odd_q[j][2*k] + s2_odd_q[j][2*k+1];
          end else begin
            s3_odd_q[j][k] <= s2_odd_q[j][2*k];
          end
        end
      end
    end
  end

  // stage 4, second level of both sums
  logic s4_valid_q;
  logic [ContextWidth-1:0] s4_ctx_q;
  payload_t s4_payload_q;
  index_t [BeatSamples-1:0] s4_t2_q;
  index_t [BeatSamples-1:0][Level2-1:0] s4_sum_q;
  bank_t [BeatSamples-1:0][Odd3-1:0] s4_odd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_ctx_q     <= '0;
      s4_payload_q <= '0;
      s4_t2_q      <= '0;
      s4_sum_q     <= '0;
      s4_odd_q     <= '0;
    end else if (s3_valid_q) begin
      s4_ctx_q     <= s3_ctx_q;
      s4_payload_q <= s3_payload_q;
      s4_t2_q      <= s3_t2_q;
      for (int j = 0; j < BeatSamples; j++) begin
        s4_sum_q[j][0] <= s3_sum_q[j][0] + s3_sum_q[j][1];
        s4_sum_q[j][1] <= s3_sum_q[j][2] + s3_sum_q[j][3];
        s4_sum_q[j][2] <= s3_sum_q[j][4];
        for (int k = 0; k < Odd3; k++) begin
          if (2 * k + 1 < Odd2) begin
            s4_odd_q[j][k] <= s3_odd_q[j][2*k] + s3_odd_q[j][2*k+1];
          end else begin
            s4_odd_q[j][k] <= s3_odd_q[j][2*k];
          end
        end
      end
    end
  end

  // stage 5, third level and the odd digit sum
  logic s5_valid_q;
  logic [ContextWidth-1:0] s5_ctx_q;
  payload_t s5_payload_q;
  index_t [BeatSamples-1:0] s5_t2_q;
  index_t [BeatSamples-1:0][Level3-1:0] s5_sum_q;
  bank_t [BeatSamples-1:0] s5_odd_sum_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_valid_q <= 1'b0;
    end else begin
      s5_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s5_ctx_q     <= '0;
      s5_payload_q <= '0;
      s5_t2_q      <= '0;
      s5_sum_q     <= '0;
      s5_odd_sum_q <= '0;
    end else if (s4_valid_q) begin
      s5_ctx_q     <= s4_ctx_q;
      s5_payload_q <= s4_payload_q;
      s5_t2_q      <= s4_t2_q;
      for (int j = 0; j < BeatSamples; j++) begin
        s5_sum_q[j][0]  <= s4_sum_q[j][0] + s4_sum_q[j][1];
        s5_sum_q[j][1]  <= s4_sum_q[j][2];
        s5_odd_sum_q[j] <= s4_odd_q[j][0] + s4_odd_q[j][1];
      end
    end
  end

  // stage 6, storage index and bank
  // The bank depends only on t2 and the odd digit sum, so it is taken beside the last index add
  // and the offset of the bank map is left unused.
  logic [BeatSamples-1:0][BankWidth-1:0] s5_bank;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [BeatSamples-1:0][OffsetWidth-1:0] s5_unused_offset;
  /* verilator lint_on UNUSEDSIGNAL */

  logic s6_valid_q;
  logic [ContextWidth-1:0] s6_ctx_q;
  payload_t s6_payload_q;
  index_t [BeatSamples-1:0] s6_index_q;
  logic [BeatSamples-1:0][BankWidth-1:0] s6_bank_q;

  for (genvar j = 0; j < BeatSamples; j++) begin : g_bank
    ppl_bank_map u_bank_map (
        .plan_i   (plans_i[s5_ctx_q]),
        .index_i  (s5_t2_q[j]),
        .odd_sum_i(s5_odd_sum_q[j]),
        .bank_o   (s5_bank[j]),
        .offset_o (s5_unused_offset[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_valid_q <= 1'b0;
    end else begin
      s6_valid_q <= s5_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s6_ctx_q     <= '0;
      s6_payload_q <= '0;
      s6_bank_q    <= '0;
      s6_index_q   <= '0;
    end else if (s5_valid_q) begin
      s6_ctx_q     <= s5_ctx_q;
      s6_payload_q <= s5_payload_q;
      s6_bank_q    <= s5_bank;
      for (int j = 0; j < BeatSamples; j++) begin
        s6_index_q[j] <= s5_sum_q[j][0] + s5_sum_q[j][1];
      end
    end
  end

  assign valid_o   = s6_valid_q;
  assign ctx_o     = s6_ctx_q;
  assign payload_o = s6_payload_q;
  assign bank_o    = s6_bank_q;

  for (genvar j = 0; j < BeatSamples; j++) begin : g_offset
    assign offset_o[j] = s6_index_q[j][IndexWidth-1:BankWidth];
  end

`ifndef SYNTHESIS
  localparam int unsigned Latency = 6;

  // the adder trees are written out for ten index terms and four levels of odd digits
  if (Terms != 10) begin : g_bad_tree
    $error("ppl_load_map expects ten index terms");
  end
  if (Odd3 != 2) begin : g_bad_odd_tree
    $error("ppl_load_map expects the odd digit sum to end on two terms in stage 4");
  end

  function automatic logic digits3_valid(digits3_t digits, logic [Count3Width-1:0] count);
    logic valid;
    valid = 1'b1;
    for (int i = 0; i < MaxDigits3; i++) begin
      if (digits[i] > Digit3Width'(2) || (Count3Width'(i) >= count && digits[i] != '0)) begin
        valid = 1'b0;
      end
    end
    return valid;
  endfunction

  function automatic logic digits5_valid(digits5_t digits, logic [Count5Width-1:0] count);
    logic valid;
    valid = 1'b1;
    for (int i = 0; i < MaxDigits5; i++) begin
      if (digits[i] > Digit5Width'(4) || (Count5Width'(i) >= count && digits[i] != '0)) begin
        valid = 1'b0;
      end
    end
    return valid;
  endfunction

  // beat and output interfaces
  a_beat_not_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> !clear_i[beat_ctx_i]);

  a_beat_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_i |-> ##Latency valid_o);

  a_output_from_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o |-> $past(
      beat_valid_i, Latency
  ) && ctx_o == $past(
      beat_ctx_i, Latency
  ));

  // lane digits and storage index
  for (genvar j = 0; j < BeatSamples; j++) begin : g_check_lane
    logic digits3_ok;
    logic digits5_ok;

    assign digits3_ok = digits3_valid(s2_n3_q[j], s2_constants.p3);
    assign digits5_ok = digits5_valid(s2_n5_q[j], s2_constants.p5);

    a_lane_digits :
    assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> digits3_ok && digits5_ok);

    a_index_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_o |-> 32'(s6_index_q[j]) < 32'(plans_i[ctx_o].size));
  end

  // per-context constants and beat base
  for (genvar c = 0; c < Contexts; c++) begin : g_check_context
    logic settled;
    logic reading;
    logic in_flight;
    logic base2_ok;
    logic base3_ok;
    logic base5_ok;

    assign settled = (setup_q[c] == g_constants[c].setup) &&
        (constants_q[c] == g_constants[c].finish);
    assign reading = (beat_valid_i && beat_ctx_i == ContextWidth'(c)) ||
        (s1_valid_q && s1_ctx_q == ContextWidth'(c)) || (s2_valid_q && s2_ctx_q == ContextWidth'(c));
    assign in_flight = reading || (s3_valid_q && s3_ctx_q == ContextWidth'(c)) ||
        (s4_valid_q && s4_ctx_q == ContextWidth'(c)) ||
        (s5_valid_q && s5_ctx_q == ContextWidth'(c)) || (valid_o && ctx_o == ContextWidth'(c));
    assign base2_ok = (base2_q[c] & ~constants_q[c].mask2) == '0;
    assign base3_ok = digits3_valid(base3_q[c], constants_q[c].p3);
    assign base5_ok = digits5_valid(base5_q[c], constants_q[c].p5);

    a_constants_settled :
    assert property (@(posedge clk_i) disable iff (!rst_ni) reading |-> settled);

    a_clear_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni) clear_i[c] |-> !in_flight);

    a_base_in_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni) base2_ok && base3_ok && base5_ok);
  end
`endif

endmodule
