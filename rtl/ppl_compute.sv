module ppl_compute
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        loaded_valid_i,
    output logic        loaded_ready_o,
    input  ppl_loaded_t loaded_i,

    // buffers
    output logic                   dst_claim_valid_o,
    input  logic                   dst_claim_ready_i,
    input  logic [BufferWidth-1:0] dst_claim_buffer_i,
    output logic                   head_has_dst_o,
    output ppl_port_t              read_o,
    input  ppl_rdata_t             rdata_i,
    output ppl_port_t              write_o,

    // finished jobs
    output logic          computed_valid_o,
    input  logic          computed_ready_i,
    output ppl_computed_t computed_o,

    output logic busy_o
);

endmodule
