module ppl_bfp_out_shift
  import ppl_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  logic                         valid_i,
    input  ppl_range_t                   range_i,
    input  logic                         inverse_i,
    output logic                         valid_o,
    output logic signed [ShiftWidth-1:0] shift_o
);

  localparam int unsigned ExtWidth = WordWidth + 1;
  localparam int MinShift = -15;
  localparam int MaxShift = 5;
  localparam int unsigned NumShifts = MaxShift - MinShift + 1;
  localparam int OutMax = (1 << (SampleWidth - 1)) - 1;
  localparam int OutMin = -(1 << (SampleWidth - 1));

  logic                         stage_valid_q;
  logic signed [  ExtWidth-1:0] high_q;
  logic signed [  ExtWidth-1:0] low_q;
  logic signed [  ExtWidth-1:0] q_high;
  logic signed [  ExtWidth-1:0] q_low;
  logic signed [  ExtWidth-1:0] i_high;
  logic signed [  ExtWidth-1:0] i_low;
  logic        [ NumShifts-1:0] fits;
  logic signed [ShiftWidth-1:0] shift_d;

  // largest value each candidate shift can take without clamping, ties round to even
  function automatic longint high_bound(input int shift);
    if (shift > 0) begin
      return (longint'(OutMax) << shift) + (longint'(1) << (shift - 1)) - 1;
    end
    return longint'(OutMax) >>> (-shift);
  endfunction

  function automatic longint low_bound(input int shift);
    if (shift > 0) begin
      return (longint'(OutMin) <<< shift) - (longint'(1) << (shift - 1));
    end
    return longint'(OutMin) >>> (-shift);
  endfunction

  // output-side range, q negated for inverse jobs
  assign i_high = ExtWidth'(range_i.i_max);
  assign i_low  = ExtWidth'(range_i.i_min);
  assign q_high = inverse_i ? -ExtWidth'(range_i.q_min) : ExtWidth'(range_i.q_max);
  assign q_low  = inverse_i ? -ExtWidth'(range_i.q_max) : ExtWidth'(range_i.q_min);

  always_ff @(posedge clk_i) begin
    high_q <= (i_high > q_high) ? i_high : q_high;
    low_q  <= (i_low < q_low) ? i_low : q_low;
  end

  // candidate checks against constants
  always_comb begin
    for (int index = 0; index < NumShifts; index++) begin
      fits[index] = (longint'(high_q) <= high_bound(index + MinShift)) &&
          (longint'(low_q) >= low_bound(index + MinShift));
    end
  end

  always_comb begin
    shift_d = ShiftWidth'(MaxShift);
    for (int index = NumShifts - 1; index >= 0; index--) begin
      if (fits[index]) begin
        shift_d = ShiftWidth'(index + MinShift);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= 1'b0;
      valid_o <= 1'b0;
      shift_o <= '0;
    end else begin
      stage_valid_q <= valid_i;
      valid_o <= stage_valid_q;
      if (stage_valid_q) begin
        shift_o <= shift_d;
      end
    end
  end

`ifndef SYNTHESIS
  a_shift_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o |-> shift_o >= ShiftWidth'(MinShift) && shift_o <= ShiftWidth'(MaxShift));
`endif

endmodule
