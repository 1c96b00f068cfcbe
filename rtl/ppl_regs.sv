module ppl_regs
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type lite_req_t = ppl_pkg::lite_req_t,
    parameter type lite_rsp_t = ppl_pkg::lite_rsp_t
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  lite_req_t        lite_req_i,
    output lite_rsp_t        lite_rsp_o,
    output ppl_regs_cfg_t    cfg_o,
    input  ppl_regs_status_t status_i,
    output logic             irq_o
);

endmodule
