module ppl_butterfly_radix3
  import ppl_pkg::*;
#(
    parameter int unsigned TermWidth = OperandWidth + 2,
    parameter int unsigned SumWidth  = TermWidth + 4
) (
    input logic clk_i,

    // registered terms
    input logic signed [TermWidth-1:0] term_re_i[3],
    input logic signed [TermWidth-1:0] term_im_i[3],
    // bit of the store rounding half that 2 * t_0 cannot carry in t_0
    input logic                        half_i,

    // z_0 to z_2, registered in step with the first radix-4 level
    output logic signed [SumWidth-1:0] sum_re_o[3],
    output logic signed [SumWidth-1:0] sum_im_o[3]
);

  localparam int unsigned Legs = 3;
  localparam int unsigned Components = 2;
  localparam int unsigned PairWidth = TermWidth + 1;
  localparam int unsigned S3 = 56756;
  localparam int unsigned S3Bits = 15;

  // u, v and 2 * t_0 with the rounding half
  logic signed [TermWidth-1:0] term[Components][Legs];
  logic signed [PairWidth-1:0] u_q[Components];
  logic signed [PairWidth-1:0] v_q[Components];
  logic signed [PairWidth-1:0] double_q[Components];

  always_comb begin
    for (int unsigned leg = 0; leg < Legs; leg++) begin
      term[0][leg] = term_re_i[leg];
      term[1][leg] = term_im_i[leg];
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Components; part++) begin
      u_q[part] <= PairWidth'(term[part][1]) + PairWidth'(term[part][2]);
      v_q[part] <= PairWidth'(term[part][1]) - PairWidth'(term[part][2]);
      double_q[part] <= {term[part][0], half_i};
    end
  end

  // w = rnd(S3 * v, 15)
  logic signed [SumWidth-1:0] w_raw[Components];
  logic [S3Bits-1:0] w_fraction[Components];

  for (genvar part = 0; part < Components; part++) begin : gen_scale
    ppl_butterfly_scale #(
        .InputWidth (PairWidth),
        .OutputWidth(SumWidth),
        .Constant   (S3),
        .FracBits   (S3Bits)
    ) u_scale (
        .clk_i     (clk_i),
        .value_i   (v_q[part]),
        .value_o   (w_raw[part]),
        .fraction_o(w_fraction[part])
    );
  end

  // c = 2 * t_0 - u and z_0 = 2 * t_0 + 2 * u, held while w is formed
  logic signed [SumWidth-1:0] center_q[2][Components];
  logic signed [SumWidth-1:0] zero_q  [3][Components];

  always_ff @(posedge clk_i) begin
    for (int unsigned part = 0; part < Components; part++) begin
      center_q[0][part] <= SumWidth'(double_q[part]) - SumWidth'(u_q[part]);
      zero_q[0][part]   <= SumWidth'(double_q[part]) + (SumWidth'(u_q[part]) <<< 1);
    end
    center_q[1] <= center_q[0];
    zero_q[1]   <= zero_q[0];
    zero_q[2]   <= zero_q[1];
  end

  // tie correction of w
  logic signed [SumWidth-1:0] w[Components];

  always_comb begin
    for (int unsigned part = 0; part < Components; part++) begin
      w[part] = w_raw[part];
      if (w_fraction[part] == '0) begin
        w[part][0] = 1'b0;
      end
    end
  end

  // z_1 and z_2, c plus and minus -i * w
  logic signed [SumWidth-1:0] one_q[Components];
  logic signed [SumWidth-1:0] two_q[Components];

  always_ff @(posedge clk_i) begin
    one_q[0] <= center_q[1][0] + w[1];
    one_q[1] <= center_q[1][1] - w[0];
    two_q[0] <= center_q[1][0] - w[1];
    two_q[1] <= center_q[1][1] + w[0];
  end

  assign sum_re_o[0] = zero_q[2][0];
  assign sum_im_o[0] = zero_q[2][1];
  assign sum_re_o[1] = one_q[0];
  assign sum_im_o[1] = one_q[1];
  assign sum_re_o[2] = two_q[0];
  assign sum_im_o[2] = two_q[1];

`ifndef SYNTHESIS
  // Every check holds for any terms, because the widths leave room for a full-scale input.
  localparam int unsigned Latency = 4;
  localparam longint RoundBound = longint'(1) << (S3Bits - 1);
  localparam int unsigned ScaledWidth = $bits(longint);

  typedef logic [Components-1:0][SumWidth-1:0] result_t;
  typedef logic [Components-1:0][ScaledWidth-1:0] scaled_t;

  // z_0 and z_1 + z_2 = 2 * c expected from the terms
  result_t zero_expected;
  result_t pair_expected;
  result_t pair_sum;
  result_t zero_seen;
  result_t w_twice;
  scaled_t scaled_v;

  always_comb begin
    for (int unsigned part = 0; part < Components; part++) begin
      zero_expected[part] = SumWidth'(signed'({term[part][0], half_i}));
      pair_expected[part] = SumWidth'(signed'({term[part][0], half_i}));
      for (int unsigned leg = 1; leg < Legs; leg++) begin
        zero_expected[part] += SumWidth'(term[part][leg]) <<< 1;
        pair_expected[part] -= SumWidth'(term[part][leg]);
      end
      pair_expected[part] <<= 1;
      scaled_v[part] = longint'(S3) * (longint'(term[part][1]) - longint'(term[part][2]));
    end
  end

  // z_1 - z_2 is 2 * w, rotated by -i
  always_comb begin
    w_twice[0]  = sum_im_o[2] - sum_im_o[1];
    w_twice[1]  = sum_re_o[1] - sum_re_o[2];
    zero_seen   = {sum_im_o[0], sum_re_o[0]};
    pair_sum[0] = sum_re_o[1] + sum_re_o[2];
    pair_sum[1] = sum_im_o[1] + sum_im_o[2];
  end

  // S3 * v waits for its w, which must be even and within half a step of it
  scaled_t [Latency-1:0] scaled_q;
  logic rotation_rounded;

  always_ff @(posedge clk_i) begin
    scaled_q <= {scaled_q[Latency-2:0], scaled_v};
  end

  always_comb begin
    longint error;
    rotation_rounded = 1'b1;
    for (int unsigned part = 0; part < Components; part++) begin
      error = ((longint'(signed'(w_twice[part])) >>> 1) <<< S3Bits) -
          longint'(signed'(scaled_q[Latency-1][part]));
      if (w_twice[part][0] || error > RoundBound || error < -RoundBound) begin
        rotation_rounded = 1'b0;
      end
    end
  end

  a_zero_latency :
  assert property (@(posedge clk_i) ##Latency zero_seen == $past(zero_expected, Latency));

  a_pair_center :
  assert property (@(posedge clk_i) ##Latency pair_sum == $past(pair_expected, Latency));

  a_rotation_rounded :
  assert property (@(posedge clk_i) ##Latency rotation_rounded);
`endif

endmodule
