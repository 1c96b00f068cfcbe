module ppl_dma
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter int unsigned NumReaders = 2,
    parameter int unsigned NumWriters = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // read clients
    input  logic         [NumReaders-1:0] rd_req_valid_i,
    output logic         [NumReaders-1:0] rd_req_ready_o,
    input  ppl_dma_req_t [NumReaders-1:0] rd_req_i,
    output logic         [NumReaders-1:0] rd_data_valid_o,
    input  logic         [NumReaders-1:0] rd_data_ready_i,
    output ppl_dma_rdata_t                rd_data_o,

    // write clients
    input  logic           [NumWriters-1:0] wr_req_valid_i,
    output logic           [NumWriters-1:0] wr_req_ready_o,
    input  ppl_dma_req_t   [NumWriters-1:0] wr_req_i,
    input  logic           [NumWriters-1:0] wr_data_valid_i,
    output logic           [NumWriters-1:0] wr_data_ready_o,
    input  ppl_dma_wdata_t [NumWriters-1:0] wr_data_i,
    output logic           [NumWriters-1:0] wr_done_valid_o,
    output ppl_dma_done_t                   wr_done_o,

    output logic idle_o
);

endmodule
