module ppl_formal_winograd
  import ppl_pkg::*;
#(
    parameter int unsigned TermWidth = OperandWidth + 2,
    parameter int unsigned SumWidth  = TermWidth + 4
) (
    input logic clk_i,

    input logic signed [TermWidth-1:0] term_re_i[5],
    input logic signed [TermWidth-1:0] term_im_i[5],
    input logic        [          1:0] half_i
);

  localparam int unsigned Radix3Legs = 3;
  localparam int unsigned Radix5Legs = 5;
  localparam int unsigned Copies = 2;
  // register stages from the terms to the sums of either kernel
  localparam int unsigned Stages = 4;
  localparam int unsigned CycleWidth = $clog2(Stages + 1);

  // two radix-3 kernels on the first three terms
  logic signed [TermWidth-1:0] radix3_term_re[Radix3Legs];
  logic signed [TermWidth-1:0] radix3_term_im[Radix3Legs];
  logic signed [ SumWidth-1:0] radix3_re     [    Copies] [Radix3Legs];
  logic signed [ SumWidth-1:0] radix3_im     [    Copies] [Radix3Legs];

  for (genvar leg = 0; leg < Radix3Legs; leg++) begin : gen_radix3_leg
    assign radix3_term_re[leg] = term_re_i[leg];
    assign radix3_term_im[leg] = term_im_i[leg];
  end

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_radix3
    ppl_butterfly_radix3 #(
        .TermWidth(TermWidth),
        .SumWidth (SumWidth)
    ) u_radix3 (
        .clk_i    (clk_i),
        .term_re_i(radix3_term_re),
        .term_im_i(radix3_term_im),
        .half_i   (half_i[0]),
        .sum_re_o (radix3_re[copy]),
        .sum_im_o (radix3_im[copy])
    );
  end

  // two radix-5 kernels on all five terms
  logic signed [SumWidth-1:0] radix5_re[Copies][Radix5Legs];
  logic signed [SumWidth-1:0] radix5_im[Copies][Radix5Legs];

  for (genvar copy = 0; copy < Copies; copy++) begin : gen_radix5
    ppl_butterfly_radix5 #(
        .TermWidth(TermWidth),
        .SumWidth (SumWidth)
    ) u_radix5 (
        .clk_i    (clk_i),
        .term_re_i(term_re_i),
        .term_im_i(term_im_i),
        .half_i   (half_i),
        .sum_re_o (radix5_re[copy]),
        .sum_im_o (radix5_im[copy])
    );
  end

  // copies agree
  logic radix3_match;
  logic radix5_match;

  always_comb begin
    radix3_match = 1'b1;
    for (int leg = 0; leg < Radix3Legs; leg++) begin
      if (radix3_re[0][leg] != radix3_re[1][leg] || radix3_im[0][leg] != radix3_im[1][leg]) begin
        radix3_match = 1'b0;
      end
    end
  end

  always_comb begin
    radix5_match = 1'b1;
    for (int leg = 0; leg < Radix5Legs; leg++) begin
      if (radix5_re[0][leg] != radix5_re[1][leg] || radix5_im[0][leg] != radix5_im[1][leg]) begin
        radix5_match = 1'b0;
      end
    end
  end

  // cycles from the start of the trace, held at the pipeline depth
  logic [CycleWidth-1:0] cycles_q = '0;
  logic                  loaded;

  assign loaded = cycles_q == CycleWidth'(Stages);

  always_ff @(posedge clk_i) begin
    if (!loaded) begin
      cycles_q <= cycles_q + 1'b1;
    end
  end

`ifdef FORMAL
  always_comb begin
    if (loaded) begin
      assert (radix3_match);
      assert (radix5_match);
    end
  end
`else
  int failures = 0;
  int checks = 0;
  int differences = 0;

  // the random start must show up at the outputs before the pipeline fills
  always_ff @(posedge clk_i) begin
    if (loaded) begin
      checks <= checks + 1;
    end else if (!radix3_match || !radix5_match) begin
      differences <= differences + 1;
    end
  end

  a_radix3_match :
  assert property (@(posedge clk_i) loaded |-> radix3_match)
  else failures++;

  a_radix5_match :
  assert property (@(posedge clk_i) loaded |-> radix5_match)
  else failures++;
`endif

endmodule
