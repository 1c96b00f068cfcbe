module ppl_butterfly_radix5
  import ppl_pkg::*;
#(
    parameter int unsigned TermWidth = OperandWidth + 2,
    parameter int unsigned SumWidth  = TermWidth + 4
) (
    input logic clk_i,

    // registered terms
    input logic signed [TermWidth-1:0] term_re_i[5],
    input logic signed [TermWidth-1:0] term_im_i[5],
    // bits of the store rounding half that 4 * t_0 cannot carry in t_0
    input logic        [          1:0] half_i,

    // z_0 to z_4 one stage after the last register, as the radix-8 sums
    output logic signed [SumWidth-1:0] sum_re_o[5],
    output logic signed [SumWidth-1:0] sum_im_o[5]
);

  localparam int unsigned Legs = 5;
  localparam int unsigned Components = 2;
  localparam int unsigned Products = 4;
  localparam int unsigned GroupWidth = TermWidth + 2;
  localparam int unsigned ConstantBits = 14;
  localparam int unsigned K2 = 36636;
  localparam int unsigned S1 = 62328;
  localparam int unsigned S12 = 100850;
  localparam int unsigned S1M2 = 23807;
  localparam int unsigned M2 = 0;
  localparam int unsigned M3 = 1;
  localparam int unsigned M4 = 2;
  localparam int unsigned M5 = 3;
  localparam int unsigned ProductConstant[Products] = '{K2, S1, S12, S1M2};

  // a_1, b_1, a_2 and b_2
  logic signed [ TermWidth-1:0] term[Components] [Legs];
  logic signed [GroupWidth-1:0] a1  [Components];
  logic signed [GroupWidth-1:0] b1  [Components];
  logic signed [GroupWidth-1:0] a2  [Components];
  logic signed [GroupWidth-1:0] b2  [Components];

  always_comb begin
    for (int unsigned leg = 0; leg < Legs; leg++) begin
      term[0][leg] = term_re_i[leg];
      term[1][leg] = term_im_i[leg];
    end
  end

  always_comb begin
    for (int unsigned part = 0; part < Components; part++) begin
      a1[part] = GroupWidth'(term[part][1]) + GroupWidth'(term[part][4]);
      b1[part] = GroupWidth'(term[part][1]) - GroupWidth'(term[part][4]);
      a2[part] = GroupWidth'(term[part][2]) + GroupWidth'(term[part][3]);
      b2[part] = GroupWidth'(term[part][2]) - GroupWidth'(term[part][3]);
    end
  end

  // A, D and B, with b_1, b_2, and 4 * t_0 with the rounding half
  logic signed [GroupWidth-1:0] all_q[Components];
  logic signed [GroupWidth-1:0] factor_q[Products][Components];
  logic signed [GroupWidth-1:0] quad_q[Components];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Components; part++) begin
      all_q[part] <= a1[part] + a2[part];
      factor_q[M2][part] <= a1[part] - a2[part];
      factor_q[M3][part] <= b1[part] + b2[part];
      factor_q[M4][part] <= b1[part];
      factor_q[M5][part] <= b2[part];
      quad_q[part] <= {term[part][0], half_i};
    end
  end

  // M_2 to M_5, rnd(C * v, 14)
  logic signed [SumWidth-1:0] product_raw[Products][Components];
  logic [ConstantBits-1:0] product_fraction[Products][Components];

  for (genvar product = 0; product < Products; product++) begin : gen_product
    for (genvar part = 0; part < Components; part++) begin : gen_part
      ppl_butterfly_scale #(
          .InputWidth (GroupWidth),
          .OutputWidth(SumWidth),
          .Constant   (ProductConstant[product]),
          .FracBits   (ConstantBits)
      ) u_scale (
          .clk_i     (clk_i),
          .value_i   (factor_q[product][part]),
          .value_o   (product_raw[product][part]),
          .fraction_o(product_fraction[product][part])
      );
    end
  end

  // c = 4 * t_0 - A and z_0 = 4 * t_0 + 4 * A, held while the products form
  logic signed [SumWidth-1:0] center_q[2][Components];
  logic signed [SumWidth-1:0] zero_q  [3][Components];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Components; part++) begin
      center_q[0][part] <= SumWidth'(quad_q[part]) - SumWidth'(all_q[part]);
      zero_q[0][part]   <= SumWidth'(quad_q[part]) + (SumWidth'(all_q[part]) <<< 2);
    end
    center_q[1] <= center_q[0];
    zero_q[1]   <= zero_q[0];
    zero_q[2]   <= zero_q[1];
  end

  // tie correction of the products
  logic signed [SumWidth-1:0] product[Products][Components];

  always_comb begin
    for (int unsigned index = 0; index < Products; index++) begin
      for (int unsigned part = 0; part < Components; part++) begin
        product[index][part] = product_raw[index][part];
        if (product_fraction[index][part] == '0) begin
          product[index][part][0] = 1'b0;
        end
      end
    end
  end

  // P_1 = c + M_2, P_2 = c - M_2, Q_1 = M_3 - M_5 and Q_2 = M_4 - M_3
  logic signed [SumWidth-1:0] p1_q[Components];
  logic signed [SumWidth-1:0] p2_q[Components];
  logic signed [SumWidth-1:0] q1_q[Components];
  logic signed [SumWidth-1:0] q2_q[Components];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Components; part++) begin
      p1_q[part] <= center_q[1][part] + product[M2][part];
      p2_q[part] <= center_q[1][part] - product[M2][part];
      q1_q[part] <= product[M3][part] - product[M5][part];
      q2_q[part] <= product[M4][part] - product[M3][part];
    end
  end

  // outputs, P plus and minus -i * Q
  // Every term is within 2^18, so each z stays below 2^23 and the sums need no extra bit.
  assign sum_re_o[0] = zero_q[2][0];
  assign sum_im_o[0] = zero_q[2][1];
  assign sum_re_o[1] = p1_q[0] + q1_q[1];
  assign sum_im_o[1] = p1_q[1] - q1_q[0];
  assign sum_re_o[4] = p1_q[0] - q1_q[1];
  assign sum_im_o[4] = p1_q[1] + q1_q[0];
  assign sum_re_o[2] = p2_q[0] + q2_q[1];
  assign sum_im_o[2] = p2_q[1] - q2_q[0];
  assign sum_re_o[3] = p2_q[0] - q2_q[1];
  assign sum_im_o[3] = p2_q[1] + q2_q[0];

`ifndef SYNTHESIS
  localparam int unsigned Latency = 4;
  localparam longint TermBound = longint'(1) << (TermWidth - 2);
  localparam longint SumLimit = longint'(1) << (SumWidth - 1);

  typedef logic [Components-1:0][SumWidth-1:0] result_t;

  // z_0 and z_1 + z_2 + z_3 + z_4 = 4 * c expected from the terms
  result_t zero_expected;
  result_t ring_expected;
  result_t zero_seen;
  result_t ring_sum;
  logic headroom;

  always_comb begin
    headroom = 1'b1;
    for (int unsigned part = 0; part < Components; part++) begin
      zero_expected[part] = SumWidth'(signed'({term[part][0], half_i}));
      ring_expected[part] = SumWidth'(signed'({term[part][0], half_i}));
      for (int unsigned leg = 1; leg < Legs; leg++) begin
        zero_expected[part] += SumWidth'(term[part][leg]) <<< 2;
        ring_expected[part] -= SumWidth'(term[part][leg]);
      end
      ring_expected[part] <<= 2;
      for (int unsigned leg = 0; leg < Legs; leg++) begin
        if (longint'(term[part][leg]) > TermBound || longint'(term[part][leg]) < -TermBound) begin
          headroom = 1'b0;
        end
      end
    end
  end

  always_comb begin
    zero_seen   = {sum_im_o[0], sum_re_o[0]};
    ring_sum[0] = sum_re_o[1] + sum_re_o[2] + sum_re_o[3] + sum_re_o[4];
    ring_sum[1] = sum_im_o[1] + sum_im_o[2] + sum_im_o[3] + sum_im_o[4];
  end

  // the P and Q adds and the output adds, taken one bit wider
  function automatic bit fits(longint value);
    return value < SumLimit && value >= -SumLimit;
  endfunction

  logic stage_fits;
  logic output_fits;

  always_comb begin
    stage_fits  = 1'b1;
    output_fits = 1'b1;
    for (int unsigned part = 0; part < Components; part++) begin
      if (!fits(
              longint'(center_q[1][part]) + longint'(product[M2][part])
          ) || !fits(
              longint'(center_q[1][part]) - longint'(product[M2][part])
          ) || !fits(
              longint'(product[M3][part]) - longint'(product[M5][part])
          ) || !fits(
              longint'(product[M4][part]) - longint'(product[M3][part])
          )) begin
        stage_fits = 1'b0;
      end
      if (!fits(
              longint'(p1_q[part]) + longint'(q1_q[1-part])
          ) || !fits(
              longint'(p1_q[part]) - longint'(q1_q[1-part])
          ) || !fits(
              longint'(p2_q[part]) + longint'(q2_q[1-part])
          ) || !fits(
              longint'(p2_q[part]) - longint'(q2_q[1-part])
          )) begin
        output_fits = 1'b0;
      end
    end
  end

  a_zero_latency :
  assert property (@(posedge clk_i) ##Latency zero_seen == $past(zero_expected, Latency));

  a_ring_center :
  assert property (@(posedge clk_i) ##Latency ring_sum == $past(ring_expected, Latency));

  a_stage_headroom :
  assert property (@(posedge clk_i) headroom |-> ##(Latency-1) stage_fits);

  a_output_headroom :
  assert property (@(posedge clk_i) headroom |-> ##Latency output_fits);
`endif

endmodule
