module ppl_formal_pass
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
#(
    parameter int unsigned P2 = 2,
    parameter int unsigned P3 = 1,
    parameter int unsigned P5 = 0,
    parameter int unsigned Pass = 0,
    // cycles allowed from start to the first group and after the last one
    parameter int unsigned StartupCycles = 10
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  ready_i,
    input  logic [IndexWidth-1:0] watch_i,
    output logic                  done_o
);

  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(job_of(P2, P3, P5));
  localparam int unsigned Size = size_of(P2, P3, P5);
  localparam int unsigned Groups = pass_groups(P2, P3, P5, Pass);
  localparam int unsigned CycleLimit = Groups + StartupCycles;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned HitWidth = 4;
  localparam int unsigned TableWidth = $clog2(Size);
  localparam int unsigned Group = pass_group(P2, P3, P5, Pass);
  localparam int unsigned Position = pass_position(P2, P3, P5, Pass);
  localparam int unsigned Radix = group_radix(Group, P2, Position);
  localparam int unsigned LegStride = leg_span(
      Group, P2, Position
  ) * group_stride(
      Group, P2, P3, P5
  );
  localparam int unsigned HalfFirstRadix = group_radix(2, P2, 0) / 2;
  localparam bit Octets = Group == 2 && Position == 0;

  // design under test
  logic                                              start;
  logic                                              busy;
  logic                                              valid;
  logic                                              last;
  logic [       NumLanes-1:0][       IndexWidth-1:0] index;
  logic [       NumLanes-1:0][        BankWidth-1:0] lane_odd_sum;
  logic [       NumLanes-1:0]                        lane_valid;
  // the twiddle indices are checked by the unit testbench
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddle;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [       NumLanes-1:0][        BankWidth-1:0] bank;
  // offsets only matter for the bijection, which the bank checker covers
  /* verilator lint_off UNUSEDSIGNAL */
  logic [       NumLanes-1:0][      OffsetWidth-1:0] offset;
  /* verilator lint_on UNUSEDSIGNAL */

  ppl_addr_gen u_addr_gen (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .start_i     (start),
      .plan_i      (Plan),
      .pass_i      (Plan.passes[Pass]),
      .busy_o      (busy),
      .valid_o     (valid),
      .ready_i     (ready_i),
      .index_o     (index),
      .odd_sum_o   (lane_odd_sum),
      .lane_valid_o(lane_valid),
      .twiddle_o   (twiddle),
      .last_o      (last)
  );

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_bank
    ppl_bank_map u_bank_map (
        .plan_i   (Plan),
        .index_i  (index[lane]),
        .odd_sum_i(lane_odd_sum[lane]),
        .bank_o   (bank[lane]),
        .offset_o (offset[lane])
    );
  end

  // one start after every reset
  logic launched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      launched_q <= 1'b0;
    end else begin
      launched_q <= 1'b1;
    end
  end

  assign start = !launched_q;

  // watched storage index, fixed while in reset
  logic [IndexWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_i;
    end
  end

  // hits of the watched index
  logic                  taken;
  logic [  NumLanes-1:0] lane_taken;
  logic [  HitWidth-1:0] hits;
  logic [  HitWidth-1:0] hit_count_q;
  logic [CountWidth-1:0] group_count_q;
  logic [CountWidth-1:0] cycle_q;
  logic                  done_q;
  logic                  ready_dropped_q;

  assign taken = valid && ready_i;

  always_comb begin
    hits = '0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_taken[lane] = taken && lane_valid[lane];
      if (lane_taken[lane] && index[lane] == watch_q) begin
        hits = hits + HitWidth'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count_q     <= '0;
      group_count_q   <= '0;
      cycle_q         <= '0;
      done_q          <= 1'b0;
      ready_dropped_q <= 1'b0;
    end else begin
      hit_count_q <= hit_count_q + hits;
      if (taken) begin
        group_count_q <= group_count_q + CountWidth'(1);
      end
      if (taken && last) begin
        done_q <= 1'b1;
      end
      if (!done_q && cycle_q != '1) begin
        cycle_q <= cycle_q + CountWidth'(1);
      end
      if (!ready_i) begin
        ready_dropped_q <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // reference odd sums, one constant per storage index
  logic [BankWidth-1:0] odd_sum_table[Size];

  for (genvar entry = 0; entry < Size; entry++) begin : g_odd_sum
    localparam logic [BankWidth-1:0] OddSum = BankWidth'(odd_sum(P2, P3, P5, entry));
    assign odd_sum_table[entry] = OddSum;
  end

  // storage indices that are leg 0 of their butterfly
  logic leg_zero_table[Size];

  for (genvar entry = 0; entry < Size; entry++) begin : g_leg_zero
    localparam bit LegZero = leg_of(P2, P3, P5, Pass, entry) == 0;
    assign leg_zero_table[entry] = LegZero;
  end

  // lane k carries leg k, a radix-3 pass carries a second butterfly r_0 / 2 above the first
  logic legs_match;

  always_comb begin
    int unsigned expected;
    logic expected_valid;
    legs_match = 1'b1;
    expected = 0;
    expected_valid = 1'b0;
    if (valid) begin
      if (!lane_valid[0] || 32'(index[0]) >= Size || !leg_zero_table[index[0][TableWidth-1:0]]) begin
        legs_match = 1'b0;
      end
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (Octets) begin
          expected = 32'(index[0]) + lane;
          expected_valid = expected < Size;
        end else if (Radix == 3) begin
          expected = 32'(index[0]) + (lane % 3) * LegStride + ((lane >= 3) ? HalfFirstRadix : 0);
          expected_valid = lane < 6;
        end else begin
          expected = 32'(index[0]) + lane * LegStride;
          expected_valid = lane < Radix;
        end
        if (lane_valid[lane] != expected_valid ||
            (expected_valid && 32'(index[lane]) != expected)) begin
          legs_match = 1'b0;
        end
      end
    end
  end

  // per-cycle conditions
  logic in_range;
  logic distinct_banks;
  logic odd_sums_match;

  always_comb begin
    in_range = 1'b1;
    distinct_banks = 1'b1;
    odd_sums_match = 1'b1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (valid && lane_valid[lane]) begin
        if (32'(index[lane]) >= Size) begin
          in_range = 1'b0;
        end else if (lane_odd_sum[lane] != odd_sum_table[index[lane][TableWidth-1:0]]) begin
          odd_sums_match = 1'b0;
        end
        for (int other = lane + 1; other < NumLanes; other++) begin
          if (lane_valid[other] && bank[lane] == bank[other]) begin
            distinct_banks = 1'b0;
          end
        end
      end
    end
  end

  logic at_most_once;
  logic group_count_ok;
  logic finished_in_time;

  assign at_most_once = 32'(hit_count_q) + 32'(hits) <= 1;
  assign group_count_ok = 32'(group_count_q) + 1 == Groups;
  assign finished_in_time = ready_dropped_q || done_q;

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  // reset in the first cycle only, a watched index inside the job
  always_comb begin
    assume (rst_ni == initialized);
    if (rst_ni) begin
      assume (32'(watch_q) < Size);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (in_range);
      assert (distinct_banks);
      assert (odd_sums_match);
      assert (legs_match);
      assert (at_most_once);
      if (taken && last) begin
        assert (group_count_ok);
      end
      if (done_q) begin
        assert (hit_count_q == HitWidth'(1));
        assert (!valid);
        assert (!busy);
      end
      if (32'(cycle_q) == CycleLimit) begin
        assert (finished_in_time);
      end
    end
  end
`else
  int failures = 0;

  a_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_range)
  else failures++;

  a_distinct_banks :
  assert property (@(posedge clk_i) disable iff (!rst_ni) distinct_banks)
  else failures++;

  a_odd_sums_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) odd_sums_match)
  else failures++;

  a_legs_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) legs_match)
  else failures++;

  a_at_most_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_most_once)
  else failures++;

  a_group_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken && last |-> group_count_ok)
  else failures++;

  a_exactly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) taken && last |=> hit_count_q == 1)
  else failures++;

  a_quiet_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !valid && !busy)
  else failures++;

  a_finished_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(cycle_q) == CycleLimit |-> finished_in_time)
  else failures++;
`endif

endmodule
