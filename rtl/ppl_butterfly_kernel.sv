module ppl_butterfly_kernel
  import ppl_pkg::*;
#(
    parameter int unsigned TermWidth = OperandWidth + 2,
    parameter int unsigned SumWidth  = TermWidth + 4
) (
    input logic clk_i,

    input ppl_radix_e                        radix_i,
    input logic signed [      TermWidth-1:0] term_re_i    [NumLanes],
    input logic signed [      TermWidth-1:0] term_im_i    [NumLanes],
    input logic        [TwiddleFracBits-1:0] fraction_re_i[NumLanes],
    input logic        [TwiddleFracBits-1:0] fraction_im_i[NumLanes],
    input logic        [       NumLanes-1:0] exact_i,
    // low bits of the store rounding half for the Winograd kernels
    input logic        [                1:0] half_low_i,

    output logic signed [SumWidth-1:0] sum_re_o[NumLanes],
    output logic signed [SumWidth-1:0] sum_im_o[NumLanes]
);

  localparam int unsigned PairWidth = TermWidth + 1;
  localparam int unsigned RotateWidth = PairWidth + 1;
  localparam int unsigned LevelWidth = RotateWidth + 1;
  localparam int unsigned HalfLanes = NumLanes / 2;
  localparam int unsigned RotateDelay = 2;
  localparam int unsigned Radix3Legs = 3;
  localparam int unsigned Radix5Legs = 5;

  typedef struct packed {
    logic signed [TermWidth-1:0] im;
    logic signed [TermWidth-1:0] re;
  } term_t;

  typedef struct packed {
    logic signed [PairWidth-1:0] im;
    logic signed [PairWidth-1:0] re;
  } pair_t;

  typedef struct packed {
    logic signed [LevelWidth-1:0] im;
    logic signed [LevelWidth-1:0] re;
  } level_t;

  typedef struct packed {
    logic signed [SumWidth-1:0] im;
    logic signed [SumWidth-1:0] re;
  } sum_t;

  function automatic logic signed [LevelWidth-1:0] level_add(
      logic signed [LevelWidth-1:0] first, logic signed [LevelWidth-1:0] second, logic subtract);
    return subtract ? first - second : first + second;
  endfunction

  function automatic logic signed [SumWidth-1:0] sum_add(
      logic signed [LevelWidth-1:0] first, logic signed [LevelWidth-1:0] second, logic subtract);
    return subtract ? SumWidth'(first) - SumWidth'(second) : SumWidth'(first) + SumWidth'(second);
  endfunction

  // tie correction of the twiddle products
  term_t term[NumLanes];

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      term[lane].re = term_re_i[lane];
      term[lane].im = term_im_i[lane];
      if (!exact_i[lane] && fraction_re_i[lane] == '0) begin
        term[lane].re[0] = 1'b0;
      end
      if (!exact_i[lane] && fraction_im_i[lane] == '0) begin
        term[lane].im[0] = 1'b0;
      end
    end
  end

  // input register
  // Only the tie correction sits ahead of this register. The ports leave the kernel 65 % of
  // the period, and a first-level add behind the correction does not fit in it.
  term_t term_q[NumLanes];
  logic [1:0] half_low_q;
  ppl_radix_e radix_term_q;

  always_ff @(posedge clk_i) begin
    term_q <= term;
    half_low_q <= half_low_i;
    radix_term_q <= radix_i;
  end

  // first level, legs m and m + 4 for radix 8 and lane pairs for radix 2
  term_t sum_first[HalfLanes];
  term_t difference_first[HalfLanes];
  term_t second[HalfLanes];
  pair_t u_q[HalfLanes];
  pair_t v_q[HalfLanes];
  ppl_radix_e radix_a_q;

  always_comb begin
    for (int unsigned leg = 0; leg < HalfLanes; leg++) begin
      unique case (radix_term_q)
        Radix8: begin
          sum_first[leg] = term_q[leg];
          difference_first[leg] = term_q[leg];
          second[leg] = term_q[leg+HalfLanes];
        end
        Radix4: begin
          sum_first[leg] = term_q[leg];
          difference_first[leg] = term_q[leg+HalfLanes];
          second[leg] = '0;
        end
        default: begin
          sum_first[leg] = term_q[2*leg];
          difference_first[leg] = term_q[2*leg];
          second[leg] = term_q[2*leg+1];
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned leg = 0; leg < HalfLanes; leg++) begin
      u_q[leg].re <= PairWidth'(sum_first[leg].re) + PairWidth'(second[leg].re);
      u_q[leg].im <= PairWidth'(sum_first[leg].im) + PairWidth'(second[leg].im);
      v_q[leg].re <= PairWidth'(difference_first[leg].re) - PairWidth'(second[leg].re);
      v_q[leg].im <= PairWidth'(difference_first[leg].im) - PairWidth'(second[leg].im);
    end
    radix_a_q <= radix_term_q;
  end

  // eighth-turn rotations of v_1 = t_1 - t_5 and v_3 = t_3 - t_7
  logic signed [RotateWidth-1:0] rotate_sum[2];
  logic signed [RotateWidth-1:0] rotate_difference[2];
  logic [TwiddleFracBits-1:0] rotate_sum_fraction[2];
  logic [TwiddleFracBits-1:0] rotate_difference_fraction[2];

  for (genvar index = 0; index < 2; index++) begin : gen_rotate
    ppl_butterfly_rotate #(
        .InputWidth (TermWidth),
        .RotateWidth(RotateWidth)
    ) u_rotate (
        .clk_i                (clk_i),
        .first_re_i           (term_q[2*index+1].re),
        .first_im_i           (term_q[2*index+1].im),
        .second_re_i          (term_q[2*index+1+HalfLanes].re),
        .second_im_i          (term_q[2*index+1+HalfLanes].im),
        .sum_o                (rotate_sum[index]),
        .difference_o         (rotate_difference[index]),
        .sum_fraction_o       (rotate_sum_fraction[index]),
        .difference_fraction_o(rotate_difference_fraction[index])
    );
  end

  // other values wait for the rotations
  pair_t u_delay_q[RotateDelay][HalfLanes];
  pair_t v_delay_q[RotateDelay][HalfLanes];
  ppl_radix_e radix_delay_q[RotateDelay];

  always_ff @(posedge clk_i) begin
    u_delay_q[0] <= u_q;
    v_delay_q[0] <= v_q;
    radix_delay_q[0] <= radix_a_q;
    for (int unsigned stage = 1; stage < RotateDelay; stage++) begin
      u_delay_q[stage] <= u_delay_q[stage-1];
      v_delay_q[stage] <= v_delay_q[stage-1];
      radix_delay_q[stage] <= radix_delay_q[stage-1];
    end
  end

  // tie correction of the rotations
  logic signed [RotateWidth-1:0] rotated_sum[2];
  logic signed [RotateWidth-1:0] rotated_difference[2];

  always_comb begin
    for (int unsigned index = 0; index < 2; index++) begin
      rotated_sum[index] = rotate_sum[index];
      rotated_difference[index] = rotate_difference[index];
      if (rotate_sum_fraction[index] == '0) begin
        rotated_sum[index][0] = 1'b0;
      end
      if (rotate_difference_fraction[index] == '0) begin
        rotated_difference[index][0] = 1'b0;
      end
    end
  end

  // second level, radix-4 inputs u and v' or the radix-2 results passed on
  ppl_radix_e radix_b;
  pair_t u_b[HalfLanes];
  pair_t v_b[HalfLanes];
  logic signed [LevelWidth-1:0] first_re[2][HalfLanes];
  logic signed [LevelWidth-1:0] first_im[2][HalfLanes];
  logic signed [LevelWidth-1:0] second_re[2][HalfLanes];
  logic signed [LevelWidth-1:0] second_im[2][HalfLanes];
  logic subtract_re[2][HalfLanes];
  logic subtract_im[2][HalfLanes];
  level_t level_q[2][HalfLanes];
  ppl_radix_e radix_c_q;

  assign radix_b = radix_delay_q[RotateDelay-1];
  assign u_b = u_delay_q[RotateDelay-1];
  assign v_b = v_delay_q[RotateDelay-1];

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned output_index = 0; output_index < HalfLanes; output_index++) begin
        first_re[side][output_index] = '0;
        first_im[side][output_index] = '0;
        second_re[side][output_index] = '0;
        second_im[side][output_index] = '0;
        subtract_re[side][output_index] = 1'b0;
        subtract_im[side][output_index] = 1'b0;
      end
    end

    if (radix_b == Radix8 || radix_b == Radix4) begin
      // a = x0 + x2, b = x0 - x2, c = x1 + x3, d = x1 - x3 on both sides
      for (int unsigned output_index = 0; output_index < HalfLanes; output_index++) begin
        first_re[0][output_index] = LevelWidth'(u_b[output_index/2].re);
        first_im[0][output_index] = LevelWidth'(u_b[output_index/2].im);
        second_re[0][output_index] = LevelWidth'(u_b[output_index/2+2].re);
        second_im[0][output_index] = LevelWidth'(u_b[output_index/2+2].im);
        subtract_re[0][output_index] = output_index[0];
        subtract_im[0][output_index] = output_index[0];
        subtract_re[1][output_index] = output_index[0];
        subtract_im[1][output_index] = output_index[0];
      end
      if (radix_b == Radix8) begin
        // v'2 = -i * v2 and v'3 = (difference, -sum) of v3
        for (int unsigned output_index = 0; output_index < 2; output_index++) begin
          first_re[1][output_index] = LevelWidth'(v_b[0].re);
          first_im[1][output_index] = LevelWidth'(v_b[0].im);
          second_re[1][output_index] = LevelWidth'(v_b[2].im);
          second_im[1][output_index] = LevelWidth'(v_b[2].re);
          subtract_im[1][output_index] = !output_index[0];
          first_re[1][output_index+2] = LevelWidth'(rotated_sum[0]);
          first_im[1][output_index+2] = LevelWidth'(rotated_difference[0]);
          second_re[1][output_index+2] = LevelWidth'(rotated_difference[1]);
          second_im[1][output_index+2] = LevelWidth'(rotated_sum[1]);
          subtract_im[1][output_index+2] = !output_index[0];
        end
      end else begin
        for (int unsigned output_index = 0; output_index < HalfLanes; output_index++) begin
          first_re[1][output_index]  = LevelWidth'(v_b[output_index/2].re);
          first_im[1][output_index]  = LevelWidth'(v_b[output_index/2].im);
          second_re[1][output_index] = LevelWidth'(v_b[output_index/2+2].re);
          second_im[1][output_index] = LevelWidth'(v_b[output_index/2+2].im);
        end
      end
    end else begin
      for (int unsigned output_index = 0; output_index < HalfLanes; output_index++) begin
        first_re[0][output_index] = LevelWidth'(u_b[output_index].re);
        first_im[0][output_index] = LevelWidth'(u_b[output_index].im);
        first_re[1][output_index] = LevelWidth'(v_b[output_index].re);
        first_im[1][output_index] = LevelWidth'(v_b[output_index].im);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned side = 0; side < 2; side++) begin
      for (int unsigned output_index = 0; output_index < HalfLanes; output_index++) begin
        level_q[side][output_index].re <= level_add(
            first_re[side][output_index],
            second_re[side][output_index],
            subtract_re[side][output_index]
        );
        level_q[side][output_index].im <= level_add(
            first_im[side][output_index],
            second_im[side][output_index],
            subtract_im[side][output_index]
        );
      end
    end
    radix_c_q <= radix_b;
  end

  // two radix-3 butterflies on lanes 0 to 2 and 3 to 5
  logic signed [SumWidth-1:0] radix3_re[2][Radix3Legs];
  logic signed [SumWidth-1:0] radix3_im[2][Radix3Legs];

  for (genvar butterfly = 0; butterfly < 2; butterfly++) begin : gen_radix3
    logic signed [TermWidth-1:0] leg_re[Radix3Legs];
    logic signed [TermWidth-1:0] leg_im[Radix3Legs];

    for (genvar leg = 0; leg < Radix3Legs; leg++) begin : gen_leg
      assign leg_re[leg] = term_q[Radix3Legs*butterfly+leg].re;
      assign leg_im[leg] = term_q[Radix3Legs*butterfly+leg].im;
    end

    ppl_butterfly_radix3 #(
        .TermWidth(TermWidth),
        .SumWidth (SumWidth)
    ) u_radix3 (
        .clk_i    (clk_i),
        .term_re_i(leg_re),
        .term_im_i(leg_im),
        .half_i   (half_low_q[0]),
        .sum_re_o (radix3_re[butterfly]),
        .sum_im_o (radix3_im[butterfly])
    );
  end

  // radix-5 butterfly on lanes 0 to 4
  logic signed [TermWidth-1:0] radix5_leg_re[Radix5Legs];
  logic signed [TermWidth-1:0] radix5_leg_im[Radix5Legs];
  logic signed [SumWidth-1:0] radix5_re[Radix5Legs];
  logic signed [SumWidth-1:0] radix5_im[Radix5Legs];

  for (genvar leg = 0; leg < Radix5Legs; leg++) begin : gen_radix5_leg
    assign radix5_leg_re[leg] = term_q[leg].re;
    assign radix5_leg_im[leg] = term_q[leg].im;
  end

  ppl_butterfly_radix5 #(
      .TermWidth(TermWidth),
      .SumWidth (SumWidth)
  ) u_radix5 (
      .clk_i    (clk_i),
      .term_re_i(radix5_leg_re),
      .term_im_i(radix5_leg_im),
      .half_i   (half_low_q),
      .sum_re_o (radix5_re),
      .sum_im_o (radix5_im)
  );

  // third level, y0 = a + c, y1 = b - i d, y2 = a - c, y3 = b + i d on each side
  sum_t side_sum[2][HalfLanes];
  sum_t lane_sum[NumLanes];

  always_comb begin
    for (int unsigned side = 0; side < 2; side++) begin
      side_sum[side][0].re = sum_add(level_q[side][0].re, level_q[side][2].re, 1'b0);
      side_sum[side][0].im = sum_add(level_q[side][0].im, level_q[side][2].im, 1'b0);
      side_sum[side][2].re = sum_add(level_q[side][0].re, level_q[side][2].re, 1'b1);
      side_sum[side][2].im = sum_add(level_q[side][0].im, level_q[side][2].im, 1'b1);
      side_sum[side][1].re = sum_add(level_q[side][1].re, level_q[side][3].im, 1'b0);
      side_sum[side][1].im = sum_add(level_q[side][1].im, level_q[side][3].re, 1'b1);
      side_sum[side][3].re = sum_add(level_q[side][1].re, level_q[side][3].im, 1'b1);
      side_sum[side][3].im = sum_add(level_q[side][1].im, level_q[side][3].re, 1'b0);
    end
  end

  // output lanes
  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      unique case (radix_c_q)
        Radix8: lane_sum[lane] = side_sum[lane%2][lane/2];
        Radix4: lane_sum[lane] = side_sum[lane/HalfLanes][lane%HalfLanes];
        Radix3: begin
          lane_sum[lane] = '0;
          if (lane < 2 * Radix3Legs) begin
            lane_sum[lane].re = radix3_re[lane/Radix3Legs][lane%Radix3Legs];
            lane_sum[lane].im = radix3_im[lane/Radix3Legs][lane%Radix3Legs];
          end
        end
        Radix5: begin
          lane_sum[lane] = '0;
          if (lane < Radix5Legs) begin
            lane_sum[lane].re = radix5_re[lane];
            lane_sum[lane].im = radix5_im[lane];
          end
        end
        default: begin
          lane_sum[lane].re = SumWidth'(level_q[lane%2][lane/2].re);
          lane_sum[lane].im = SumWidth'(level_q[lane%2][lane/2].im);
        end
      endcase
    end
  end

  // output register
  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      sum_re_o[lane] <= lane_sum[lane].re;
      sum_im_o[lane] <= lane_sum[lane].im;
    end
  end

`ifndef SYNTHESIS
  // The kernel has no valid or reset, so every check holds on idle cycles too. The select is
  // realigned with its data here, and the valid pipeline lives in the parent.
  localparam int unsigned KernelLatency = 6;
  localparam int unsigned SelectDelay = KernelLatency - 1;

  typedef logic [1:0][SumWidth-1:0] result_t;

  // results as {im, re}, and the values expected from the corrected terms
  result_t [NumLanes-1:0] result;
  result_t [NumLanes-1:0] radix2_expected;
  result_t [1:0] radix3_zero;
  result_t [1:0] radix3_expected;
  result_t radix5_expected;
  logic radix3_unused_zero;
  logic radix5_unused_zero;

  always_comb begin
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      result[lane] = {sum_im_o[lane], sum_re_o[lane]};
    end
    radix3_zero = {result[Radix3Legs], result[0]};
  end

  always_comb begin
    for (int unsigned pair = 0; pair < HalfLanes; pair++) begin
      radix2_expected[2*pair][0]   = SumWidth'(term[2*pair].re) + SumWidth'(term[2*pair+1].re);
      radix2_expected[2*pair][1]   = SumWidth'(term[2*pair].im) + SumWidth'(term[2*pair+1].im);
      radix2_expected[2*pair+1][0] = SumWidth'(term[2*pair].re) - SumWidth'(term[2*pair+1].re);
      radix2_expected[2*pair+1][1] = SumWidth'(term[2*pair].im) - SumWidth'(term[2*pair+1].im);
    end
  end

  // z_0 of the Winograd kernels, 2 or 4 times the leg sum with the rounding half
  always_comb begin
    for (int unsigned butterfly = 0; butterfly < 2; butterfly++) begin
      radix3_expected[butterfly] = {2{SumWidth'(half_low_i[0])}};
      for (int unsigned leg = 0; leg < Radix3Legs; leg++) begin
        radix3_expected[butterfly][0] += SumWidth'(term[Radix3Legs*butterfly+leg].re) <<< 1;
        radix3_expected[butterfly][1] += SumWidth'(term[Radix3Legs*butterfly+leg].im) <<< 1;
      end
    end
    radix5_expected = {2{SumWidth'(half_low_i)}};
    for (int unsigned leg = 0; leg < Radix5Legs; leg++) begin
      radix5_expected[0] += SumWidth'(term[leg].re) <<< 2;
      radix5_expected[1] += SumWidth'(term[leg].im) <<< 2;
    end
  end

  // lanes past the Winograd legs
  always_comb begin
    radix3_unused_zero = 1'b1;
    radix5_unused_zero = 1'b1;
    for (int unsigned lane = Radix5Legs; lane < NumLanes; lane++) begin
      if (result[lane] != '0) begin
        radix5_unused_zero = 1'b0;
        if (lane >= 2 * Radix3Legs) begin
          radix3_unused_zero = 1'b0;
        end
      end
    end
  end

  a_select_aligned :
  assert property (@(posedge clk_i) ##SelectDelay radix_c_q == $past(radix_i, SelectDelay));

  a_radix2_latency :
  assert property (@(posedge clk_i) radix_i == Radix2 |-> ##KernelLatency result == $past(
      radix2_expected, KernelLatency
  ));

  a_radix3_latency :
  assert property (@(posedge clk_i) radix_i == Radix3 |-> ##KernelLatency radix3_zero == $past(
      radix3_expected, KernelLatency
  ));

  a_radix5_latency :
  assert property (@(posedge clk_i) radix_i == Radix5 |-> ##KernelLatency result[0] == $past(
      radix5_expected, KernelLatency
  ));

  a_radix3_unused_zero :
  assert property (@(posedge clk_i) radix_i == Radix3 |-> ##KernelLatency radix3_unused_zero);

  a_radix5_unused_zero :
  assert property (@(posedge clk_i) radix_i == Radix5 |-> ##KernelLatency radix5_unused_zero);
`endif

endmodule
