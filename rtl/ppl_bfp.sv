module ppl_bfp
  import ppl_pkg::*;
(
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // words written by a pass
    input logic                            valid_i,
    input logic      [       NumLanes-1:0] lane_valid_i,
    input ppl_word_t [       NumLanes-1:0] data_i,
    input logic                            last_i,
    input ppl_mode_e                       mode_i,
    input logic      [FixedShiftWidth-1:0] fixed_shift_i,

    // shift of the next pass, taken from the finished pass's peak
    output logic                         peak_valid_o,
    output logic signed [ShiftWidth-1:0] shift_o
);

  // peak of this group joined to the running peak
  logic [PeakWidth-1:0] group_peak;
  logic [PeakWidth-1:0] pass_peak;
  logic [PeakWidth-1:0] running_q;

  always_comb begin
    group_peak = '0;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      if (lane_valid_i[lane]) begin
        group_peak |= word_magnitude(data_i[lane].i) | word_magnitude(data_i[lane].q);
      end
    end
    pass_peak = running_q | group_peak;
  end

  logic signed [ShiftWidth-1:0] next_shift;

  assign next_shift = operand_shift(mode_i, fixed_shift_i, pass_peak);

  // the group after a last one already belongs to the next pass
  logic pass_end;

  assign pass_end = valid_i && last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      peak_valid_o <= 1'b0;
      shift_o <= '0;
    end else begin
      peak_valid_o <= pass_end;
      if (valid_i) begin
        running_q <= last_i ? '0 : pass_peak;
        if (last_i) begin
          shift_o <= next_shift;
        end
      end
    end
  end

`ifndef SYNTHESIS
  localparam logic signed [ShiftWidth-1:0] MinShift = -ShiftWidth'(OperandWidth - 1);
  localparam logic signed [ShiftWidth-1:0] MaxShift = ShiftWidth'(7);

  a_peak_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) peak_valid_o |-> $past(pass_end));
  a_last_gives_peak :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_end |=> peak_valid_o);
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_valid_o |-> shift_o >= MinShift && shift_o <= MaxShift);
  a_running_cleared :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_end |=> running_q == '0);
`endif

endmodule
