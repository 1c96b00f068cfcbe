module ppl_butterfly_store
  import ppl_pkg::*;
#(
    parameter int unsigned SumWidth = OperandWidth + 6,
    localparam int unsigned MaxStoreShift = 3
) (
    // the rounding half of the store shift is already included in sum_i
    input logic signed [SumWidth-1:0] sum_i,
    input logic [StoreShiftWidth-1:0] store_shift_i,

    output logic signed [WordWidth-1:0] word_o,
    output logic                        sat_o
);

  localparam logic signed [SumWidth-1:0] WordMax = SumWidth'((1 << (WordWidth - 1)) - 1);
  localparam logic signed [SumWidth-1:0] WordMin = -SumWidth'(1 << (WordWidth - 1));

  logic signed [SumWidth-1:0] shifted;
  logic remainder;
  logic above;
  logic below;

  // a zero remainder after the added half marks a tie, which rounds to even
  always_comb begin
    shifted   = sum_i >>> store_shift_i;
    remainder = 1'b0;
    for (int unsigned bit_index = 0; bit_index < MaxStoreShift; bit_index++) begin
      if (bit_index < int'(store_shift_i)) begin
        remainder |= sum_i[bit_index];
      end
    end
    if (store_shift_i != '0 && !remainder) begin
      shifted[0] = 1'b0;
    end
  end

  assign above = shifted > WordMax;
  assign below = shifted < WordMin;

  always_comb begin
    if (above) begin
      word_o = WordMax[WordWidth-1:0];
    end else if (below) begin
      word_o = WordMin[WordWidth-1:0];
    end else begin
      word_o = shifted[WordWidth-1:0];
    end
    sat_o = above || below;
  end

endmodule
