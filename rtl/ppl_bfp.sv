module ppl_bfp
  import ppl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // words written by a pass
    input logic                           valid_i,
    input logic      [      NumLanes-1:0] lane_valid_i,
    input ppl_word_t [      NumLanes-1:0] data_i,
    input logic                           last_i,
    input ppl_mode_e                      mode_i,
    input logic      [               2:0] fixed_shift_i,

    // peak of the finished pass and the next pass's shift
    output logic                         peak_valid_o,
    output logic        [PeakWidth-1:0]  peak_o,
    output logic signed [ShiftWidth-1:0] shift_o
);

endmodule
