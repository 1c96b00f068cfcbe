module ppl_addr_gen
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  logic      start_i,
    input  ppl_plan_t plan_i,
    input  ppl_pass_t pass_i,
    output logic      busy_o,

    // one butterfly group a cycle
    output logic                                          valid_o,
    input  logic                                          ready_i,
    output logic [      NumLanes-1:0][      IndexWidth-1:0] index_o,
    output logic [      NumLanes-1:0]                       lane_valid_o,
    output logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddle_o,
    output logic                                          last_o
);

endmodule
