module ppl_butterfly_operand
  import ppl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic signed [ WordWidth-1:0] value_i,
    input logic signed [ShiftWidth-1:0] shift_i,

    output logic signed [OperandWidth-1:0] floor_o,
    output logic                           round_o,
    output logic                           sat_o
);

  localparam int unsigned MaxRightShift = 7;
  localparam int unsigned MaxLeftShift = 17;
  localparam int unsigned RightWidth = $clog2(MaxRightShift + 1);
  localparam int unsigned LeftWidth = $clog2(MaxLeftShift + 1);
  localparam int unsigned ScaledWidth = WordWidth + MaxLeftShift;
  localparam logic signed [ScaledWidth-1:0] OperandMax = ScaledWidth'((1 << (OperandWidth - 1)) - 1);
  localparam logic signed [ScaledWidth-1:0] OperandMin = -ScaledWidth'(1 << (OperandWidth - 1));
  localparam logic signed [ScaledWidth-1:0] BelowMin = OperandMin - 1;

  logic [RightWidth-1:0] right;
  logic [LeftWidth-1:0] left;
  logic signed [ScaledWidth-1:0] scaled;
  logic guard;
  logic sticky;
  logic round_up;
  logic above;
  logic below;
  logic lifted;

  // shift amounts
  always_comb begin
    right = '0;
    left  = '0;
    if (shift_i > 0) begin
      right = RightWidth'(shift_i);
    end else begin
      left = LeftWidth'(-shift_i);
    end
  end

  // floor and convergent round decision
  always_comb begin
    scaled = ScaledWidth'(value_i) <<< left;
    guard  = 1'b0;
    sticky = 1'b0;
    if (right != 0) begin
      scaled = ScaledWidth'(value_i >>> right);
      guard  = value_i[right-1];
      for (int unsigned bit_index = 0; bit_index + 1 < MaxRightShift; bit_index++) begin
        if (bit_index + 1 < int'(right)) begin
          sticky |= value_i[bit_index];
        end
      end
    end
    round_up = guard & (sticky | scaled[0]);
  end

  // clamp to the operand width
  assign above  = scaled > OperandMax || (scaled == OperandMax && round_up);
  assign below  = scaled < BelowMin || (scaled == BelowMin && !round_up);
  assign lifted = scaled == BelowMin && round_up;

  // the increment is left to the consumer, which folds it into its own adder
  always_ff @(posedge clk_i) begin
    if (above) begin
      floor_o <= OperandMax[OperandWidth-1:0];
    end else if (below || lifted) begin
      floor_o <= OperandMin[OperandWidth-1:0];
    end else begin
      floor_o <= scaled[OperandWidth-1:0];
    end
    round_o <= round_up && !above && !below && !lifted;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_o <= 1'b0;
    end else begin
      sat_o <= above || below;
    end
  end

endmodule
