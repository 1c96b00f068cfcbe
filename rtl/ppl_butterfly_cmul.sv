module ppl_butterfly_cmul
  import ppl_pkg::*;
#(
    parameter int unsigned TermWidth   = OperandWidth + 2,
    parameter int unsigned AddendWidth = 3
) (
    input logic clk_i,
    input logic rst_ni,

    input logic signed  [OperandWidth-1:0] floor_re_i,
    input logic signed  [OperandWidth-1:0] floor_im_i,
    input logic                            round_re_i,
    input logic                            round_im_i,
    input ppl_twiddle_t                    twiddle_i,
    input logic                            bypass_i,
    input logic         [ AddendWidth-1:0] addend_i,

    output logic signed [      TermWidth-1:0] term_re_o,
    output logic signed [      TermWidth-1:0] term_im_o,
    output logic        [TwiddleFracBits-1:0] fraction_re_o,
    output logic        [TwiddleFracBits-1:0] fraction_im_o,
    output logic                              exact_o
);

  localparam int unsigned LowWidth = TwiddleWidth / 2;
  localparam int unsigned HighWidth = TwiddleWidth - LowWidth;
  localparam int unsigned HighProductWidth = OperandWidth + HighWidth;
  localparam int unsigned LowProductWidth = OperandWidth + LowWidth + 1;
  localparam int unsigned ProductWidth = OperandWidth + TwiddleWidth;
  localparam int unsigned CorrectionWidth = TwiddleWidth + 1;
  localparam logic signed [ProductWidth-1:0] Half = ProductWidth'(1 << (TwiddleFracBits - 1));

  // twiddle halves, high part signed and low part unsigned
  logic signed [HighWidth-1:0] c_high;
  logic signed [HighWidth-1:0] d_high;
  logic signed [LowWidth:0] c_low;
  logic signed [LowWidth:0] d_low;

  assign c_high = twiddle_i.re[TwiddleWidth-1-:HighWidth];
  assign d_high = twiddle_i.im[TwiddleWidth-1-:HighWidth];
  assign c_low  = {1'b0, twiddle_i.re[LowWidth-1:0]};
  assign d_low  = {1'b0, twiddle_i.im[LowWidth-1:0]};

  // first multiplier stage, half products of the operand floors
  logic signed [HighProductWidth-1:0] x_c_high_q;
  logic signed [HighProductWidth-1:0] y_d_high_q;
  logic signed [HighProductWidth-1:0] x_d_high_q;
  logic signed [HighProductWidth-1:0] y_c_high_q;
  logic signed [LowProductWidth-1:0] x_c_low_q;
  logic signed [LowProductWidth-1:0] y_d_low_q;
  logic signed [LowProductWidth-1:0] x_d_low_q;
  logic signed [LowProductWidth-1:0] y_c_low_q;
  logic signed [CorrectionWidth-1:0] re_correction_q;
  logic signed [CorrectionWidth-1:0] im_correction_q;
  logic signed [TermWidth-1:0] bypass_re_q;
  logic signed [TermWidth-1:0] bypass_im_q;
  logic bypass_q;

  always_ff @(posedge clk_i) begin
    x_c_high_q  <= HighProductWidth'(floor_re_i * c_high);
    y_d_high_q  <= HighProductWidth'(floor_im_i * d_high);
    x_d_high_q  <= HighProductWidth'(floor_re_i * d_high);
    y_c_high_q  <= HighProductWidth'(floor_im_i * c_high);
    x_c_low_q   <= LowProductWidth'(floor_re_i * c_low);
    y_d_low_q   <= LowProductWidth'(floor_im_i * d_low);
    x_d_low_q   <= LowProductWidth'(floor_re_i * d_low);
    y_c_low_q   <= LowProductWidth'(floor_im_i * c_low);
    bypass_re_q <= TermWidth'(floor_re_i) + TermWidth'(addend_i) + TermWidth'(round_re_i);
    bypass_im_q <= TermWidth'(floor_im_i) + TermWidth'(addend_i) + TermWidth'(round_im_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bypass_q <= 1'b0;
    end else begin
      bypass_q <= bypass_i;
    end
  end

  // the operand increments times the twiddle, added in the second stage
  always_ff @(posedge clk_i) begin
    re_correction_q <= (round_re_i ? CorrectionWidth'(twiddle_i.re) : '0)
        - (round_im_i ? CorrectionWidth'(twiddle_i.im) : '0);
    im_correction_q <= (round_re_i ? CorrectionWidth'(twiddle_i.im) : '0)
        + (round_im_i ? CorrectionWidth'(twiddle_i.re) : '0);
  end

  // second multiplier stage, half products summed with the rounding half
  logic signed [ProductWidth-1:0] re_sum;
  logic signed [ProductWidth-1:0] im_sum;

  assign re_sum = ((ProductWidth'(x_c_high_q) - ProductWidth'(y_d_high_q)) <<< LowWidth)
      + ProductWidth'(x_c_low_q) - ProductWidth'(y_d_low_q) + ProductWidth'(re_correction_q) + Half;
  assign im_sum = ((ProductWidth'(x_d_high_q) + ProductWidth'(y_c_high_q)) <<< LowWidth)
      + ProductWidth'(x_d_low_q) + ProductWidth'(y_c_low_q) + ProductWidth'(im_correction_q) + Half;

  // the tie correction of the rounding is applied by the next stage from the fraction
  always_ff @(posedge clk_i) begin
    if (bypass_q) begin
      term_re_o <= bypass_re_q;
      term_im_o <= bypass_im_q;
    end else begin
      term_re_o <= re_sum[TwiddleFracBits+:TermWidth];
      term_im_o <= im_sum[TwiddleFracBits+:TermWidth];
    end
    fraction_re_o <= re_sum[TwiddleFracBits-1:0];
    fraction_im_o <= im_sum[TwiddleFracBits-1:0];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exact_o <= 1'b0;
    end else begin
      exact_o <= bypass_q;
    end
  end

endmodule
