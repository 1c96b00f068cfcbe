module ppl_butterfly
  import ppl_pkg::*;
#(
    parameter type side_t = logic
) (
    input logic clk_i,
    input logic rst_ni,

    input logic                                    valid_i,
    input ppl_radix_e                              radix_i,
    input logic signed [ShiftWidth-1:0]            shift_i,
    input logic [1:0]                              store_shift_i,
    input ppl_word_t [NumLanes-1:0]                data_i,
    input ppl_twiddle_t [NumTwiddlePorts-1:0]      twiddle_i,
    input side_t                                   side_i,

    output logic                         valid_o,
    output ppl_word_t [NumLanes-1:0]     data_o,
    output logic [ButterflySatWidth-1:0] sat_o,
    output side_t                        side_o
);

endmodule
