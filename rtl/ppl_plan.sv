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

  localparam int unsigned Radix8Log2 = 3;
  localparam int unsigned MinPowerLog2 = 7;
  localparam int unsigned MaxPowerLog2 = 12;
  localparam int unsigned MaxPowerPasses = (MaxPowerLog2 + Radix8Log2 - 1) / Radix8Log2;
  localparam int unsigned FixedShiftWidth = 3;
  localparam int unsigned OutShiftLsb = 24;
  localparam int unsigned OutShiftWidth = 4;

  logic plannable;
  logic [1:0] first_log2;
  logic [PassWidth:0] num_passes;
  ppl_radix_e first_radix;
  ppl_plan_t plan;

  // only power-of-two jobs without error get a plan
  assign plannable = job_i.error == ErrNone && job_i.p3 == '0 && job_i.p5 == '0 &&
      job_i.p2 >= 4'(MinPowerLog2) && job_i.p2 <= 4'(MaxPowerLog2);

  // radix list from P2
  always_comb begin
    unique case (job_i.p2)
      4'd7, 4'd10: first_log2 = 2'd1;
      4'd8, 4'd11: first_log2 = 2'd2;
      default: first_log2 = 2'd3;
    endcase
    num_passes = (job_i.p2 >= 4'd10) ? (PassWidth + 1)'(4) : (PassWidth + 1)'(3);
  end

  always_comb begin
    unique case (first_log2)
      2'd1: first_radix = Radix2;
      2'd2: first_radix = Radix4;
      default: first_radix = Radix8;
    endcase
  end

  // pass fields
  always_comb begin
    plan = '0;
    if (plannable) begin
      plan.n_log2 = job_i.p2;
      plan.num_passes = num_passes;
      plan.first_log2 = first_log2;
      for (int p = 0; p < MaxPowerPasses; p++) begin
        if (p < int'(num_passes)) begin
          if (p == 0) begin
            plan.passes[p].radix = first_radix;
            plan.passes[p].span_log2 = '0;
            // g is log2 r_0 minus one
            plan.passes[p].store_shift = first_log2 - 2'd1;
          end else begin
            plan.passes[p].radix = Radix8;
            plan.passes[p].span_log2 = 4'(first_log2) + 4'(Radix8Log2 * (p - 1));
            plan.passes[p].store_shift = 2'd2;
          end
          plan.passes[p].twiddle_shift = 4'(MaxLog2N - Radix8Log2 * p) - 4'(first_log2);
        end
      end

      // mode-dependent shifts
      // Only fixed jobs have a checked schedule word, so the other modes keep
      // zero fixed shifts. Unscaled jobs also store with g = 0.
      unique case (job_i.mode)
        ModeFixed: begin
          plan.output_shift = job_i.schedule[OutShiftLsb+:OutShiftWidth];
          for (int p = 0; p < MaxPowerPasses; p++) begin
            if (p < int'(num_passes)) begin
              plan.passes[p].fixed_shift = job_i.schedule[FixedShiftWidth*p+:FixedShiftWidth];
            end
          end
        end
        ModeUnscaled: begin
          for (int p = 0; p < MaxPowerPasses; p++) begin
            plan.passes[p].store_shift = '0;
          end
        end
        default: ;
      endcase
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

  always_ff @(posedge clk_i) begin
    if (job_valid_i && job_ready_o) begin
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
