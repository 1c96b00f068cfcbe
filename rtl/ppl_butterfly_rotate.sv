module ppl_butterfly_rotate
  import ppl_pkg::*;
#(
    parameter int unsigned InputWidth  = OperandWidth + 2,
    parameter int unsigned RotateWidth = InputWidth + 2
) (
    input logic clk_i,

    // the value rotated is first - second
    input logic signed [InputWidth-1:0] first_re_i,
    input logic signed [InputWidth-1:0] first_im_i,
    input logic signed [InputWidth-1:0] second_re_i,
    input logic signed [InputWidth-1:0] second_im_i,

    // rnd(K * (re + im), 16) and rnd(K * (im - re), 16) before the tie correction
    output logic signed [    RotateWidth-1:0] sum_o,
    output logic signed [    RotateWidth-1:0] difference_o,
    output logic        [TwiddleFracBits-1:0] sum_fraction_o,
    output logic        [TwiddleFracBits-1:0] difference_fraction_o
);

  localparam int unsigned ScaledWidth = RotateWidth + TwiddleFracBits;
  localparam int unsigned Cos45 = 46341;
  localparam int unsigned Cos45Low = 'h105;
  localparam int unsigned Cos45High = Cos45 - Cos45Low;
  localparam logic signed [ScaledWidth-1:0] KHigh = ScaledWidth'(Cos45High);
  localparam logic signed [ScaledWidth-1:0] KLow = ScaledWidth'(Cos45Low);
  localparam logic signed [ScaledWidth-1:0] Half = ScaledWidth'(1 << (TwiddleFracBits - 1));

  // sum and difference of the components of first - second
  logic signed [RotateWidth-1:0] re;
  logic signed [RotateWidth-1:0] im;
  logic signed [RotateWidth-1:0] sum_q;
  logic signed [RotateWidth-1:0] difference_q;

  assign re = RotateWidth'(first_re_i) - RotateWidth'(second_re_i);
  assign im = RotateWidth'(first_im_i) - RotateWidth'(second_im_i);

  always_ff @(posedge clk_i) begin
    sum_q <= re + im;
    difference_q <= im - re;
  end

  // constant multiplier, first stage
  logic signed [ScaledWidth-1:0] sum_high_q;
  logic signed [ScaledWidth-1:0] sum_low_q;
  logic signed [ScaledWidth-1:0] difference_high_q;
  logic signed [ScaledWidth-1:0] difference_low_q;

  always_ff @(posedge clk_i) begin
    sum_high_q <= ScaledWidth'(sum_q) * KHigh;
    sum_low_q <= ScaledWidth'(sum_q) * KLow + Half;
    difference_high_q <= ScaledWidth'(difference_q) * KHigh;
    difference_low_q <= ScaledWidth'(difference_q) * KLow + Half;
  end

  // constant multiplier, second stage
  logic signed [ScaledWidth-1:0] sum_scaled;
  logic signed [ScaledWidth-1:0] difference_scaled;

  assign sum_scaled = sum_high_q + sum_low_q;
  assign difference_scaled = difference_high_q + difference_low_q;

  always_ff @(posedge clk_i) begin
    sum_o <= sum_scaled[TwiddleFracBits+:RotateWidth];
    difference_o <= difference_scaled[TwiddleFracBits+:RotateWidth];
    sum_fraction_o <= sum_scaled[TwiddleFracBits-1:0];
    difference_fraction_o <= difference_scaled[TwiddleFracBits-1:0];
  end

endmodule
