module ppl_drain
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic          computed_valid_i,
    output logic          computed_ready_o,
    input  ppl_computed_t computed_i,

    // buffers
    output ppl_port_t              read_o,
    input  ppl_rdata_t             rdata_i,
    output logic                   release_valid_o,
    output logic [BufferWidth-1:0] release_buffer_o,

    // sample writes
    output logic           wr_req_valid_o,
    input  logic           wr_req_ready_i,
    output ppl_dma_req_t   wr_req_o,
    output logic           wr_data_valid_o,
    input  logic           wr_data_ready_i,
    output ppl_dma_wdata_t wr_data_o,

    // job handed on after its last W beat
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output ppl_result_t result_o,

    output logic busy_o
);

endmodule
