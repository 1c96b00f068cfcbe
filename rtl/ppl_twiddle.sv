module ppl_twiddle
  import ppl_pkg::*;
(
    input  logic                                            clk_i,
    input  logic                                            rst_ni,
    input  logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] index_i,
    output ppl_twiddle_t [NumTwiddlePorts-1:0]              twiddle_o
);

endmodule
