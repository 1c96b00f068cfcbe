module ppl_job_queue
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  ppl_regs_cfg_t             cfg_i,
    output logic [RingIndexWidth-1:0] dring_cons_o,
    output logic                      busy_o,

    // descriptor reads
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    output ppl_dma_req_t   rd_req_o,
    input  logic           rd_data_valid_i,
    output logic           rd_data_ready_o,
    input  ppl_dma_rdata_t rd_data_i,

    // decoded jobs
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output ppl_job_t job_o
);

endmodule
