module ppl_formal_drain
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
#(
    parameter int unsigned P2 = 2,
    parameter int unsigned P3 = 1,
    parameter int unsigned P5 = 0,
    // cycles allowed from start to the first beat and after the last one
    parameter int unsigned LatencyLimit = 10,
    // most proofs take a beat on every cycle to stay short, the simulation stalls at random
    parameter bit Stalls = 1,
    // stall cycles a proof allows in one run, and whether they must be consecutive, read by the
    // proofs only
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned StallLimit = 0,
    parameter bit OneStallRun = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  ready_i,
    input  logic [IndexWidth-1:0] watch_i,
    output logic                  done_o
);

  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(job_of(P2, P3, P5));
  localparam int unsigned Size = size_of(P2, P3, P5);
  localparam int unsigned Beats = Size / BeatSamples;
  localparam int unsigned BeatWidth = IndexWidth - $clog2(BeatSamples);
  localparam int unsigned CycleLimit = Beats + LatencyLimit;
  localparam int unsigned CountWidth = 8;
  localparam int unsigned HitWidth = 4;
  localparam int unsigned TableWidth = $clog2(Size);

  // expected place of every output, and the place of every storage index
  logic [  BankWidth-1:0] output_bank  [Size];
  logic [OffsetWidth-1:0] output_offset[Size];
  logic [  BankWidth-1:0] index_bank   [Size];

  for (genvar position = 0; position < Size; position++) begin : g_table
    localparam int unsigned Index = drain_index(P2, P3, P5, position);
    localparam logic [BankWidth-1:0] Bank = BankWidth'(bank_of(P2, P3, P5, Index));
    localparam logic [BankWidth-1:0] OwnBank = BankWidth'(bank_of(P2, P3, P5, position));
    assign output_bank[position]   = Bank;
    assign output_offset[position] = OffsetWidth'(Index / NumBanks);
    assign index_bank[position]    = OwnBank;
  end

  // one job after every reset
  localparam int unsigned ContextWidth = 3;
  localparam logic [ContextWidth-1:0] JobContext = ContextWidth'(5);

  logic job_ready;
  logic job_taken_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_taken_q <= 1'b0;
    end else if (job_ready) begin
      job_taken_q <= 1'b1;
    end
  end

  // design under test
  logic                                     ready;
  logic                                     valid;
  logic [ BeatSamples-1:0][  BankWidth-1:0] bank;
  logic [ BeatSamples-1:0][OffsetWidth-1:0] offset;
  logic [ContextWidth-1:0]                  job_context;
  logic                                     last;

  ppl_drain_index #(
      .ContextWidth(ContextWidth)
  ) u_drain_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(!job_taken_q),
      .job_ready_o(job_ready),
      .plan_i     (Plan),
      .context_i  (JobContext),
      .valid_o    (valid),
      .ready_i    (ready),
      .bank_o     (bank),
      .offset_o   (offset),
      .context_o  (job_context),
      .last_o     (last)
  );

  // watched storage index, fixed while in reset
  logic [IndexWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_i;
    end
  end

  // beats in output order
  logic                  taken;
  logic [ BeatWidth-1:0] beat_q;
  logic [  HitWidth-1:0] hits;
  logic [  HitWidth-1:0] hit_count_q;
  logic                  done_q;
  logic [CountWidth-1:0] cycle_q;
  logic [CountWidth-1:0] stalls_q;
  logic                  places_match;
  logic                  tags_match;

  assign ready = ready_i || !Stalls;
  assign taken = valid && ready;

  always_comb begin
    places_match = 1'b1;
    hits = '0;
    for (int lane = 0; lane < BeatSamples; lane++) begin
      int unsigned position;
      position = BeatSamples * 32'(beat_q) + lane;
      if (valid) begin
        if (position >= Size || bank[lane] != output_bank[position] ||
            offset[lane] != output_offset[position]) begin
          places_match = 1'b0;
        end
      end
      if (taken && bank[lane] == index_bank[watch_q[TableWidth-1:0]] &&
          offset[lane] == OffsetWidth'(watch_q >> BankWidth)) begin
        hits = hits + HitWidth'(1);
      end
    end
  end

  assign tags_match = !valid || (job_context == JobContext && last == (32'(beat_q) == Beats - 1));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q      <= '0;
      hit_count_q <= '0;
      done_q      <= 1'b0;
      cycle_q     <= '0;
      stalls_q    <= '0;
    end else begin
      hit_count_q <= hit_count_q + hits;
      if (taken) begin
        beat_q <= beat_q + BeatWidth'(1);
        if (32'(beat_q) == Beats - 1) begin
          done_q <= 1'b1;
        end
      end
      if (cycle_q != '1) begin
        cycle_q <= cycle_q + CountWidth'(1);
      end
      if (valid && !ready && stalls_q != '1) begin
        stalls_q <= stalls_q + CountWidth'(1);
      end
    end
  end

  assign done_o = done_q;

  logic at_most_once;
  logic finished_in_time;

  assign at_most_once = 32'(hit_count_q) + 32'(hits) <= 1;
  // one cycle later for every beat held back
  assign finished_in_time = done_q || 32'(cycle_q) < CycleLimit + 32'(stalls_q);

`ifdef FORMAL
  // The proofs compare only the beat that holds the watched index, because its reference is
  // fixed in time and stays cheap when stalls make the beat count symbolic.
  logic watched_places_match;

  always_comb begin
    int unsigned watched_beat;
    watched_beat = 32'(watch_q) / BeatSamples;
    watched_places_match = !valid || 32'(beat_q) < Beats;
    for (int lane = 0; lane < BeatSamples; lane++) begin
      int unsigned position;
      position = BeatSamples * watched_beat + lane;
      if (valid && 32'(beat_q) == watched_beat &&
          (bank[lane] != output_bank[position] || offset[lane] != output_offset[position])) begin
        watched_places_match = 1'b0;
      end
    end
  end

  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
    if (rst_ni) begin
      assume (32'(watch_q) < Size);
    end
  end

  logic stall_run_over_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stall_run_over_q <= 1'b0;
    end else if (stalls_q != '0 && valid && ready) begin
      stall_run_over_q <= 1'b1;
    end
  end

  always_comb begin
    if (32'(stalls_q) >= StallLimit || (OneStallRun && stall_run_over_q)) begin
      assume (ready || !valid);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (watched_places_match);
      assert (tags_match);
      assert (at_most_once);
      if (done_q) begin
        assert (hit_count_q == HitWidth'(1));
        assert (!valid);
      end
      assert (finished_in_time);
    end
  end
`else
  int failures = 0;

  a_places_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) places_match)
  else failures++;

  a_tags_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tags_match)
  else failures++;

  a_at_most_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_most_once)
  else failures++;

  a_exactly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      taken && 32'(beat_q) == Beats - 1 |=> hit_count_q == 1)
  else failures++;

  a_quiet_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q |-> !valid)
  else failures++;

  a_finished_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished_in_time)
  else failures++;
`endif

endmodule
