module ppl_buffer_pool
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // allocation
    input  logic                   load_claim_valid_i,
    output logic                   load_claim_ready_o,
    output logic [BufferWidth-1:0] load_claim_buffer_o,
    input  logic                   dst_claim_valid_i,
    output logic                   dst_claim_ready_o,
    output logic [BufferWidth-1:0] dst_claim_buffer_o,
    input  logic                   head_has_dst_i,
    input  logic                   load_release_valid_i,
    input  logic [BufferWidth-1:0] load_release_buffer_i,
    input  logic                   drain_release_valid_i,
    input  logic [BufferWidth-1:0] drain_release_buffer_i,
    output logic [ NumBuffers-1:0] free_o,

    // lane ports
    input  ppl_port_t  load_write_i,
    input  ppl_port_t  compute_read_i,
    output ppl_rdata_t compute_rdata_o,
    input  ppl_port_t  compute_write_i,
    input  ppl_port_t  drain_read_i,
    output ppl_rdata_t drain_rdata_o
);

endmodule
