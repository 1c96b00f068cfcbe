module ppl_formal_load
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
#(
    parameter int unsigned P2 = 2,
    parameter int unsigned P3 = 1,
    parameter int unsigned P5 = 0,
    // cycles from reset to the first beat, the map constants settle in two
    parameter int unsigned SetupCycles = 3,
    parameter int unsigned LatencyLimit = 10,
    // most proofs feed context 0 on every cycle to stay short, the simulation varies both
    parameter bit Interleave = 1,
    parameter bit Stalls = 1,
    // stall cycles a proof allows in one run, read by the proofs only
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned StallLimit = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic                  beat_valid_i,
    input  logic                  beat_ctx_i,
    input  logic [IndexWidth-1:0] watch_i,
    output logic [           1:0] done_o
);

  localparam int unsigned Contexts = 2;
  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(job_of(P2, P3, P5));
  localparam int unsigned Size = size_of(P2, P3, P5);
  localparam int unsigned Beats = Size / BeatSamples;
  localparam int unsigned BeatWidth = IndexWidth - $clog2(BeatSamples);
  localparam int unsigned HitWidth = 4;
  localparam int unsigned TableWidth = $clog2(Size);
  localparam int unsigned SetupWidth = 4;
  localparam int unsigned CycleLimit = SetupCycles + Beats + LatencyLimit;
  localparam int unsigned CountWidth = 8;

  typedef struct packed {
    logic                 ctx;
    logic [BeatWidth-1:0] beat;
  } tag_t;

  // expected place of every sample, and the place of every storage index
  logic [  BankWidth-1:0] sample_bank  [Size];
  logic [OffsetWidth-1:0] sample_offset[Size];
  logic [  BankWidth-1:0] index_bank   [Size];

  for (genvar position = 0; position < Size; position++) begin : g_table
    localparam int unsigned Index = load_index(P2, P3, P5, position);
    localparam logic [BankWidth-1:0] Bank = BankWidth'(bank_of(P2, P3, P5, Index));
    localparam logic [BankWidth-1:0] OwnBank = BankWidth'(bank_of(P2, P3, P5, position));
    assign sample_bank[position]   = Bank;
    assign sample_offset[position] = OffsetWidth'(Index / NumBanks);
    assign index_bank[position]    = OwnBank;
  end

  // beats of both contexts, in any interleaving
  logic [SetupWidth-1:0]                setup_q;
  logic [  Contexts-1:0][BeatWidth-1:0] sent_q;
  logic [  Contexts-1:0]                sending;
  logic                                 beat_valid;
  logic                                 beat_ctx;
  tag_t                                 beat_tag;
  logic                                 clear;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      setup_q <= '0;
    end else if (32'(setup_q) < SetupCycles) begin
      setup_q <= setup_q + SetupWidth'(1);
    end
  end

  assign clear = setup_q == '0;

  always_comb begin
    for (int c = 0; c < Contexts; c++) begin
      sending[c] = 32'(sent_q[c]) < Beats;
    end
  end

  assign beat_ctx = Interleave && beat_ctx_i;
  assign beat_valid = (beat_valid_i || !Stalls) && 32'(setup_q) == SetupCycles && sending[beat_ctx];
  assign beat_tag = '{ctx: beat_ctx, beat: sent_q[beat_ctx]};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else if (beat_valid) begin
      sent_q[beat_ctx] <= sent_q[beat_ctx] + BeatWidth'(1);
    end
  end

  // design under test
  logic                                    map_valid;
  logic                                    map_ctx;
  tag_t                                    map_tag;
  logic [BeatSamples-1:0][  BankWidth-1:0] map_bank;
  logic [BeatSamples-1:0][OffsetWidth-1:0] map_offset;

  ppl_load_map #(
      .Contexts    (Contexts),
      .ContextWidth(1),
      .payload_t   (tag_t)
  ) u_load_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .plans_i       ({Contexts{Plan}}),
      .clear_i       ({Contexts{clear}}),
      .beat_valid_i  (beat_valid),
      .beat_ctx_i    (beat_ctx),
      .beat_payload_i(beat_tag),
      .valid_o       (map_valid),
      .ctx_o         (map_ctx),
      .payload_o     (map_tag),
      .bank_o        (map_bank),
      .offset_o      (map_offset)
  );

  // watched storage index, fixed while in reset
  logic [IndexWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      watch_q <= watch_i;
    end
  end

  // compare every lane with the reference and count hits per context
  logic                              places_match;
  logic                              ctx_matches;
  logic [HitWidth-1:0]               hits;
  logic [Contexts-1:0][HitWidth-1:0] hit_count_q;
  logic [Contexts-1:0]               done_q;
  logic                              final_beat;

  always_comb begin
    places_match = 1'b1;
    hits = '0;
    for (int lane = 0; lane < BeatSamples; lane++) begin
      int unsigned position;
      position = BeatSamples * 32'(map_tag.beat) + lane;
      if (map_valid) begin
        if (position >= Size || map_bank[lane] != sample_bank[position] ||
            map_offset[lane] != sample_offset[position]) begin
          places_match = 1'b0;
        end
        if (map_bank[lane] == index_bank[watch_q[TableWidth-1:0]] &&
            map_offset[lane] == OffsetWidth'(watch_q >> BankWidth)) begin
          hits = hits + HitWidth'(1);
        end
      end
    end
  end

  assign ctx_matches = !map_valid || map_ctx == map_tag.ctx;
  assign final_beat  = map_valid && 32'(map_tag.beat) == Beats - 1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_count_q <= '0;
      done_q      <= '0;
    end else if (map_valid) begin
      hit_count_q[map_tag.ctx] <= hit_count_q[map_tag.ctx] + hits;
      if (final_beat) begin
        done_q[map_tag.ctx] <= 1'b1;
      end
    end
  end

  assign done_o = done_q;

  // context 0 finishes in time, one cycle later for every cycle it was not fed
  logic [CountWidth-1:0] cycle_q;
  logic [CountWidth-1:0] stalls_q;
  logic                  stall;

  assign stall = 32'(setup_q) == SetupCycles && sending[0] &&
      !((beat_valid_i || !Stalls) && !beat_ctx);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle_q  <= '0;
      stalls_q <= '0;
    end else begin
      if (cycle_q != '1) begin
        cycle_q <= cycle_q + CountWidth'(1);
      end
      if (stall && stalls_q != '1) begin
        stalls_q <= stalls_q + CountWidth'(1);
      end
    end
  end

  logic at_most_once;
  logic finished_in_time;

  assign at_most_once = !map_valid || 32'(hit_count_q[map_tag.ctx]) + 32'(hits) <= 1;
  assign finished_in_time = done_q[0] || 32'(cycle_q) < CycleLimit + 32'(stalls_q);

`ifdef FORMAL
  // The proofs compare only the beat that holds the watched index, because its reference is
  // fixed in time and stays cheap when stalls make the beat count symbolic.
  logic watched_places_match;

  always_comb begin
    int unsigned watched_beat;
    watched_beat = 32'(watch_q) / BeatSamples;
    watched_places_match = !map_valid || 32'(map_tag.beat) < Beats;
    for (int lane = 0; lane < BeatSamples; lane++) begin
      int unsigned position;
      position = BeatSamples * watched_beat + lane;
      if (map_valid && 32'(map_tag.beat) == watched_beat &&
          (map_bank[lane] != sample_bank[position] ||
           map_offset[lane] != sample_offset[position])) begin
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

  always_comb begin
    if (32'(stalls_q) >= StallLimit) begin
      assume (!stall);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (watched_places_match);
      assert (ctx_matches);
      assert (at_most_once);
      for (int c = 0; c < Contexts; c++) begin
        if (done_q[c]) begin
          assert (hit_count_q[c] == HitWidth'(1));
        end
      end
      assert (finished_in_time);
    end
  end
`else
  int failures = 0;

  a_places_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) places_match)
  else failures++;

  a_ctx_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ctx_matches)
  else failures++;

  a_at_most_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_most_once)
  else failures++;

  a_exactly_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_beat |=> hit_count_q[$past(
      map_tag.ctx
  )] == 1)
  else failures++;

  a_finished_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished_in_time)
  else failures++;
`endif

endmodule
