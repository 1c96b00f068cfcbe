module ppl_load
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         planned_valid_i,
    output logic         planned_ready_o,
    input  ppl_planned_t planned_i,

    // sample reads
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    output ppl_dma_req_t   rd_req_o,
    input  logic           rd_data_valid_i,
    output logic           rd_data_ready_o,
    input  ppl_dma_rdata_t rd_data_i,

    // buffers
    output logic                   claim_valid_o,
    input  logic                   claim_ready_i,
    input  logic [BufferWidth-1:0] claim_buffer_i,
    output logic                   release_valid_o,
    output logic [BufferWidth-1:0] release_buffer_o,
    output ppl_port_t              write_o,

    // loaded jobs and error tokens, in job order
    output logic        loaded_valid_o,
    input  logic        loaded_ready_i,
    output ppl_loaded_t loaded_o,
    output logic        token_valid_o,
    input  logic        token_ready_i,
    output ppl_result_t token_o,

    output logic busy_o
);

endmodule
