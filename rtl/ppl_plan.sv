module ppl_plan
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic         clk_i,
    input  logic         rst_ni,
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  ppl_job_t     job_i,
    output logic         planned_valid_o,
    input  logic         planned_ready_i,
    output ppl_planned_t planned_o
);

endmodule
