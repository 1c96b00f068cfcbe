module ppl_completion
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input logic          clk_i,
    input logic          rst_ni,
    input ppl_regs_cfg_t cfg_i,

    // drained jobs, error tokens and the drain's write responses
    input  logic          result_valid_i,
    output logic          result_ready_o,
    input  ppl_result_t   result_i,
    input  logic          token_valid_i,
    output logic          token_ready_o,
    input  ppl_result_t   token_i,
    input  logic          drain_done_valid_i,
    input  ppl_dma_done_t drain_done_i,

    // record writes
    output logic           wr_req_valid_o,
    input  logic           wr_req_ready_i,
    output ppl_dma_req_t   wr_req_o,
    output logic           wr_data_valid_o,
    input  logic           wr_data_ready_i,
    output ppl_dma_wdata_t wr_data_o,
    input  logic           done_valid_i,
    input  ppl_dma_done_t  done_i,

    // status
    output logic [RingIndexWidth-1:0] cring_prod_o,
    output logic                      cpl_done_o,
    output logic                      cpl_error_o,
    output logic [RingIndexWidth-1:0] cpl_error_index_o,
    output logic                      busy_o
);

endmodule
