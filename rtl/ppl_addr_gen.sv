module ppl_addr_gen
  import ppl_pkg::*;
#(
    // every unit takes the configuration, this one needs none of it
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_cfg_t Cfg = DefaultCfg
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic      clk_i,
    // disable iff of the assertions reads the reset as a plain signal
    /* verilator lint_off SYNCASYNCNET */
    input  logic      rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic      start_i,
    // only the size and the addressing fields are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t plan_i,
    input  ppl_pass_t pass_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic      busy_o,

    // one butterfly group a cycle
    output logic                                              valid_o,
    input  logic                                              ready_i,
    output logic [       NumLanes-1:0][       IndexWidth-1:0] index_o,
    output logic [       NumLanes-1:0]                        lane_valid_o,
    output logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddle_o,
    output logic                                              last_o
);

  localparam int unsigned GroupWidth = IndexWidth - BankWidth;
  localparam int unsigned SpanWidth = $bits(pass_i.span_log2);

  typedef logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddles_t;

  logic                                       start;
  logic                                       advance;
  logic                                       busy_q;
  logic                                       last_q;
  logic      [GroupWidth-1:0]                 next_group_q;
  logic      [GroupWidth-1:0]                 final_group_q;
  logic      [ SpanWidth-1:0]                 span_q;
  twiddles_t                                  twiddle_step_q;
  twiddles_t                                  twiddle_q;
  logic      [  NumLanes-1:0][IndexWidth-1:0] index_q;

  logic      [GroupWidth-1:0]                 final_group;
  twiddles_t                                  twiddle_step;
  logic      [GroupWidth-1:0]                 group;
  logic      [ SpanWidth-1:0]                 span;
  logic      [GroupWidth-1:0]                 low_mask;
  logic      [GroupWidth-1:0]                 low_part;
  logic      [GroupWidth-1:0]                 high_part;
  logic      [IndexWidth-1:0]                 base;
  logic                                       twiddle_restart;

  assign start   = start_i && !busy_q;
  assign advance = busy_q && ready_i && !last_q;

  // pass constants
  always_comb begin
    for (int i = 0; i < GroupWidth; i++) begin
      final_group[i] = i + BankWidth < int'(plan_i.n_log2);
    end
  end

  always_comb begin
    twiddle_step = '0;
    if (pass_i.radix == Radix8) begin
      for (int m = 1; m <= NumTwiddlePorts; m++) begin
        twiddle_step[m-1] = TwiddleIndexWidth'(m) << pass_i.twiddle_shift;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      final_group_q  <= final_group;
      span_q         <= pass_i.span_log2;
      twiddle_step_q <= twiddle_step;
    end
  end

  // control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      last_q       <= 1'b0;
      next_group_q <= '0;
    end else if (start) begin
      busy_q       <= 1'b1;
      last_q       <= final_group == '0;
      next_group_q <= GroupWidth'(1);
    end else if (busy_q && ready_i) begin
      if (last_q) begin
        busy_q <= 1'b0;
      end else begin
        last_q       <= next_group_q == final_group_q;
        next_group_q <= next_group_q + GroupWidth'(1);
      end
    end
  end

  // leg indices
  // The group number is split at the span. Its low bits are j, the rest moves
  // up past the three lane bits, and the lane fills the gap. A radix-2 or
  // radix-4 first pass has a span of zero, so lane l reads 8 * group + l and
  // the butterflies of a group take consecutive values of d_1 to fill all
  // eight banks.
  assign group = start ? '0 : next_group_q;
  assign span  = start ? pass_i.span_log2 : span_q;

  always_comb begin
    for (int i = 0; i < GroupWidth; i++) begin
      low_mask[i] = i < int'(span);
    end
  end

  assign low_part = group & low_mask;
  assign high_part = group & ~low_mask;
  assign base = IndexWidth'(low_part) | (IndexWidth'(high_part) << BankWidth);

  always_ff @(posedge clk_i) begin
    if (start || advance) begin
      for (int m = 0; m < NumLanes; m++) begin
        index_q[m] <= base | (IndexWidth'(m) << span);
      end
    end
  end

  // twiddle accumulators
  assign twiddle_restart = low_part == '0;

  always_ff @(posedge clk_i) begin
    if (start || (advance && twiddle_restart)) begin
      twiddle_q <= '0;
    end else if (advance) begin
      for (int m = 0; m < NumTwiddlePorts; m++) begin
        twiddle_q[m] <= twiddle_q[m] + twiddle_step_q[m];
      end
    end
  end

  assign busy_o       = busy_q;
  assign valid_o      = busy_q;
  assign last_o       = last_q;
  assign index_o      = index_q;
  assign twiddle_o    = twiddle_q;
  assign lane_valid_o = '1;

`ifndef SYNTHESIS
  logic stalled;

  assign stalled = valid_o && !ready_i;

  a_valid_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> valid_o);

  a_index_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(index_o));

  a_twiddle_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(twiddle_o));

  a_last_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stalled |=> $stable(last_o));

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> !busy_o);

  a_start_radix :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> pass_i.radix == Radix8 || pass_i.radix == Radix4 || pass_i.radix == Radix2);

  a_short_radix_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i && pass_i.radix != Radix8 |-> pass_i.span_log2 == '0);

  a_span_fits :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    start_i |-> 4'(pass_i.span_log2) + 4'(BankWidth) <= plan_i.n_log2);

  a_last_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    valid_o && last_o |-> next_group_q == final_group_q + GroupWidth'(1));

  a_last_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o && ready_i && last_o |=> !busy_o);
`endif

endmodule
