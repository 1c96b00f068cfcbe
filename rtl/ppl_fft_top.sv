module ppl_fft_top
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type lite_req_t = ppl_pkg::lite_req_t,
    parameter type lite_rsp_t = ppl_pkg::lite_rsp_t,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    output logic      irq_o
);

endmodule
