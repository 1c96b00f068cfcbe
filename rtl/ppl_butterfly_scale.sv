module ppl_butterfly_scale
  import ppl_pkg::*;
#(
    parameter int unsigned InputWidth  = OperandWidth + 3,
    parameter int unsigned OutputWidth = OperandWidth + 6,
    parameter int unsigned Constant    = 1 << TwiddleFracBits,
    parameter int unsigned FracBits    = TwiddleFracBits
) (
    input logic clk_i,

    input logic signed [InputWidth-1:0] value_i,

    // rnd(Constant * value, FracBits) before the tie correction
    output logic signed [OutputWidth-1:0] value_o,
    output logic        [   FracBits-1:0] fraction_o
);

  localparam int unsigned LowBits = 9;
  localparam int unsigned ProductWidth = OutputWidth + FracBits;
  localparam int unsigned ConstantLow = Constant & ((1 << LowBits) - 1);
  localparam int unsigned ConstantHigh = Constant - ConstantLow;
  localparam logic signed [ProductWidth-1:0] High = ProductWidth'(ConstantHigh);
  localparam logic signed [ProductWidth-1:0] Low = ProductWidth'(ConstantLow);
  localparam logic signed [ProductWidth-1:0] Half = ProductWidth'(1 << (FracBits - 1));

  // first stage, partial products of the constant halves
  logic signed [ProductWidth-1:0] high_q;
  logic signed [ProductWidth-1:0] low_q;

  always_ff @(posedge clk_i) begin
    high_q <= ProductWidth'(value_i) * High;
    low_q  <= ProductWidth'(value_i) * Low + Half;
  end

  // second stage, sum and split
  logic signed [ProductWidth-1:0] scaled;

  assign scaled = high_q + low_q;

  always_ff @(posedge clk_i) begin
    value_o <= scaled[FracBits+:OutputWidth];
    fraction_o <= scaled[FracBits-1:0];
  end

endmodule
