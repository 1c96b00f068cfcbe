module ppl_plan
  import ppl_pkg::*;
#(
    // every unit takes the configuration, this one needs none of it
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_cfg_t Cfg = DefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic         clk_i,
    // disable iff of the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         job_valid_i,
    output logic         job_ready_o,
    input  ppl_job_t     job_i,
    output logic         planned_valid_o,
    input  logic         planned_ready_i,
    output ppl_planned_t planned_o
);

  ppl_plan_t plan;

  // only jobs without error get a plan
  always_comb begin
    plan = '0;
    if (job_i.error == ErrNone) begin
      plan = ppl_plan_pkg::plan_of(job_i);
    end
  end

  // pipeline register
  assign job_ready_o = !planned_valid_o || planned_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planned_valid_o <= 1'b0;
    end else if (job_ready_o) begin
      planned_valid_o <= job_valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      planned_o <= '0;
    end else if (job_valid_i && job_ready_o) begin
      planned_o.job  <= job_i;
      planned_o.plan <= plan;
    end
  end

`ifndef SYNTHESIS
  logic planned_stalled;
  logic job_stalled;

  assign planned_stalled = planned_valid_o && !planned_ready_i;
  assign job_stalled = job_valid_i && !job_ready_o;

  a_planned_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) planned_stalled |=> planned_valid_o);

  a_planned_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) planned_stalled |=> $stable(planned_o));

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_stalled |=> job_valid_i);

  a_job_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_stalled |=> $stable(job_i));

  a_error_zero_plan :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    planned_valid_o && planned_o.job.error != ErrNone |-> planned_o.plan == '0);

  a_pass_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    planned_valid_o |-> planned_o.plan.num_passes <= (PassWidth + 1)'(MaxPasses));
`endif

endmodule
