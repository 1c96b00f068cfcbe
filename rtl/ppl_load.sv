module ppl_load
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic         clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic         rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic         planned_valid_i,
    output logic         planned_ready_o,
    input  ppl_planned_t planned_i,

    // sample reads
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    output ppl_dma_req_t   rd_req_o,
    input  logic           rd_data_valid_i,
    output logic           rd_data_ready_o,
    input  ppl_dma_rdata_t rd_data_i,

    // buffers
    output logic                        claim_valid_o,
    input  logic                        claim_ready_i,
    input  logic      [BufferWidth-1:0] claim_buffer_i,
    output logic                        release_valid_o,
    output logic      [BufferWidth-1:0] release_buffer_o,
    output ppl_port_t                   write_o,

    // loaded jobs and error tokens, in job order
    output logic        loaded_valid_o,
    input  logic        loaded_ready_i,
    output ppl_loaded_t loaded_o,
    output logic        token_valid_o,
    input  logic        token_ready_i,
    output ppl_result_t token_o,

    output logic busy_o
);

  localparam int unsigned Contexts = Cfg.load_contexts;
  localparam int unsigned ContextWidth = (Contexts > 1) ? $clog2(Contexts) : 1;
  localparam int unsigned CountWidth = $clog2(Contexts + 1);
  localparam int unsigned BeatWidth = IndexWidth - $clog2(BeatSamples);
  localparam int unsigned LaneShift = $clog2(BeatSamples);
  localparam logic [ContextWidth-1:0] LastContext = ContextWidth'(Contexts - 1);

  typedef logic [ContextWidth-1:0] context_t;

  // contexts
  logic         [   Contexts-1:0]                  ctx_valid_q;
  logic         [   Contexts-1:0]                  ctx_rejected_q;
  logic         [   Contexts-1:0]                  ctx_claimed_q;
  logic         [   Contexts-1:0]                  ctx_issued_q;
  logic         [   Contexts-1:0]                  ctx_receiving_q;
  logic         [   Contexts-1:0]                  ctx_dropping_q;
  logic         [   Contexts-1:0]                  ctx_loaded_q;
  logic         [   Contexts-1:0]                  ctx_failed_q;
  logic         [   Contexts-1:0][  BeatWidth-1:0] ctx_beat_q;
  logic         [   Contexts-1:0][BufferWidth-1:0] ctx_buffer_q;
  logic         [   Contexts-1:0][  PeakWidth-1:0] ctx_peak_q;
  ppl_planned_t [   Contexts-1:0]                  ctx_job_q;

  context_t                                        head_q;
  context_t                                        tail_q;
  context_t                                        issue_q;
  logic         [ CountWidth-1:0]                  count_q;

  logic                                            alloc;
  logic                                            dealloc;
  logic                                            claim_fire;
  logic                                            request_fire;
  logic                                            skip;
  logic                                            beat_fire;
  context_t                                        beat_ctx;
  logic                                            beat_drop;

  // pipeline registers, stage 1 holds the beat, stage 2 the widened words, stage 3 the lanes
  logic                                            s1_valid_q;
  logic                                            s1_write_q;
  logic                                            s1_end_q;
  logic                                            s1_fail_q;
  context_t                                        s1_ctx_q;
  logic         [  BeatWidth-1:0]                  s1_beat_q;
  ppl_sample_t  [BeatSamples-1:0]                  s1_sample_q;

  logic                                            s2_valid_q;
  logic                                            s2_write_q;
  logic                                            s2_end_q;
  logic                                            s2_fail_q;
  context_t                                        s2_ctx_q;
  logic         [BeatSamples-1:0][ IndexWidth-1:0] s2_index_q;
  ppl_word_t    [BeatSamples-1:0]                  s2_word_q;

  logic                                            s3_write_q;
  logic                                            s3_end_q;
  logic                                            s3_fail_q;
  context_t                                        s3_ctx_q;
  logic         [  PeakWidth-1:0]                  s3_mag_q;
  logic         [BufferWidth-1:0]                  s3_buffer_q;
  logic         [BeatSamples-1:0][  BankWidth-1:0] s3_bank_q;
  logic         [BeatSamples-1:0][OffsetWidth-1:0] s3_offset_q;
  ppl_word_t    [BeatSamples-1:0]                  s3_word_q;

  function automatic context_t next_ctx(context_t ctx);
    return (ctx == LastContext) ? '0 : ctx + 1'b1;
  endfunction

  // allocation and retirement
  assign planned_ready_o = (count_q != CountWidth'(Contexts));
  assign alloc = planned_valid_i && planned_ready_o;
  assign dealloc = (loaded_valid_o && loaded_ready_i) || (token_valid_o && token_ready_i);

  // issue, in order: claim, then one read request
  logic issue_pending;

  assign issue_pending = ctx_valid_q[issue_q] && !ctx_issued_q[issue_q];
  assign skip = issue_pending && ctx_rejected_q[issue_q];
  assign claim_valid_o = issue_pending && !ctx_rejected_q[issue_q] && !ctx_claimed_q[issue_q];
  assign rd_req_valid_o = issue_pending && !ctx_rejected_q[issue_q] && ctx_claimed_q[issue_q];
  assign claim_fire = claim_valid_o && claim_ready_i;
  assign request_fire = rd_req_valid_o && rd_req_ready_i;

  always_comb begin
    rd_req_o.addr  = ctx_job_q[issue_q].job.src_addr;
    rd_req_o.beats = DmaBeatsWidth'(1) << (ctx_job_q[issue_q].plan.n_log2 - 4'(LaneShift));
    rd_req_o.tag   = DmaTagWidth'(issue_q);
  end

  // read data
  assign rd_data_ready_o = |ctx_receiving_q;
  assign beat_fire = rd_data_valid_i && rd_data_ready_o;
  assign beat_ctx = context_t'(rd_data_i.tag);
  assign beat_drop = rd_data_i.error || ctx_dropping_q[beat_ctx];

  // context state
  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    logic alloc_here;
    logic issue_here;
    logic beat_here;
    logic end_here;

    assign alloc_here = alloc && (tail_q == context_t'(c));
    assign issue_here = issue_q == context_t'(c);
    assign beat_here  = beat_fire && (beat_ctx == context_t'(c));
    assign end_here   = s3_end_q && (s3_ctx_q == context_t'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_valid_q[c]     <= 1'b0;
        ctx_rejected_q[c]  <= 1'b0;
        ctx_claimed_q[c]   <= 1'b0;
        ctx_issued_q[c]    <= 1'b0;
        ctx_receiving_q[c] <= 1'b0;
        ctx_dropping_q[c]  <= 1'b0;
        ctx_loaded_q[c]    <= 1'b0;
        ctx_failed_q[c]    <= 1'b0;
        ctx_beat_q[c]      <= '0;
      end else if (alloc_here) begin
        ctx_valid_q[c]     <= 1'b1;
        ctx_rejected_q[c]  <= planned_i.job.error != ErrNone;
        ctx_claimed_q[c]   <= 1'b0;
        ctx_issued_q[c]    <= 1'b0;
        ctx_receiving_q[c] <= 1'b0;
        ctx_dropping_q[c]  <= 1'b0;
        ctx_loaded_q[c]    <= 1'b0;
        ctx_failed_q[c]    <= 1'b0;
        ctx_beat_q[c]      <= '0;
      end else if (dealloc && (head_q == context_t'(c))) begin
        ctx_valid_q[c] <= 1'b0;
      end else begin
        if (issue_here && claim_fire) begin
          ctx_claimed_q[c] <= 1'b1;
        end
        if (issue_here && (request_fire || skip)) begin
          ctx_issued_q[c]    <= 1'b1;
          ctx_receiving_q[c] <= request_fire;
        end
        if (beat_here) begin
          ctx_beat_q[c] <= ctx_beat_q[c] + 1'b1;
          if (rd_data_i.error) begin
            ctx_dropping_q[c] <= 1'b1;
          end
          if (rd_data_i.last) begin
            ctx_receiving_q[c] <= 1'b0;
          end
        end
        if (end_here) begin
          ctx_loaded_q[c] <= !s3_fail_q;
          ctx_failed_q[c] <= s3_fail_q;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        ctx_job_q[c]  <= planned_i;
        ctx_peak_q[c] <= '0;
      end else if (s3_write_q && (s3_ctx_q == context_t'(c))) begin
        ctx_peak_q[c] <= ctx_peak_q[c] | s3_mag_q;
      end
      if (issue_here && claim_fire) begin
        ctx_buffer_q[c] <= claim_buffer_i;
      end
    end
  end

  // pointers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q  <= '0;
      tail_q  <= '0;
      issue_q <= '0;
      count_q <= '0;
    end else begin
      if (alloc) begin
        tail_q <= next_ctx(tail_q);
      end
      if (dealloc) begin
        head_q <= next_ctx(head_q);
      end
      if (request_fire || skip) begin
        issue_q <= next_ctx(issue_q);
      end
      if (alloc && !dealloc) begin
        count_q <= count_q + 1'b1;
      end else if (dealloc && !alloc) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // stage 1, beat capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_write_q <= 1'b0;
      s1_end_q   <= 1'b0;
      s1_fail_q  <= 1'b0;
    end else begin
      s1_valid_q <= beat_fire;
      s1_write_q <= beat_fire && !beat_drop;
      s1_end_q   <= beat_fire && rd_data_i.last;
      s1_fail_q  <= beat_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_fire) begin
      s1_ctx_q    <= beat_ctx;
      s1_beat_q   <= ctx_beat_q[beat_ctx];
      s1_sample_q <= rd_data_i.data;
    end
  end

  // stage 2, widen and digit-reverse
  ppl_plan_t s1_plan;
  logic s1_inverse;
  logic [BeatSamples-1:0][IndexWidth-1:0] s1_index;
  ppl_word_t [BeatSamples-1:0] s1_word;

  assign s1_plan = ctx_job_q[s1_ctx_q].plan;
  assign s1_inverse = ctx_job_q[s1_ctx_q].job.inverse;

  for (genvar j = 0; j < BeatSamples; j++) begin : g_widen
    logic signed [WordWidth-1:0] q_wide;

    assign q_wide = WordWidth'(s1_sample_q[j].q);
    assign s1_word[j].i = WordWidth'(s1_sample_q[j].i);
    assign s1_word[j].q = s1_inverse ? -q_wide : q_wide;

    ppl_digit_reverse u_digit_reverse (
        .plan_i  (s1_plan),
        .sample_i({s1_beat_q, LaneShift'(j)}),
        .index_o (s1_index[j])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
      s2_write_q <= 1'b0;
      s2_end_q   <= 1'b0;
      s2_fail_q  <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      s2_write_q <= s1_write_q;
      s2_end_q   <= s1_end_q;
      s2_fail_q  <= s1_fail_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s1_valid_q) begin
      s2_ctx_q   <= s1_ctx_q;
      s2_index_q <= s1_index;
      s2_word_q  <= s1_word;
    end
  end

  // stage 3, bank map and beat peak
  ppl_plan_t s2_plan;
  logic [BeatSamples-1:0][BankWidth-1:0] s2_bank;
  logic [BeatSamples-1:0][OffsetWidth-1:0] s2_offset;
  logic [PeakWidth-1:0] s2_mag;

  assign s2_plan = ctx_job_q[s2_ctx_q].plan;

  for (genvar j = 0; j < BeatSamples; j++) begin : g_map
    ppl_bank_map u_bank_map (
        .plan_i  (s2_plan),
        .index_i (s2_index_q[j]),
        .bank_o  (s2_bank[j]),
        .offset_o(s2_offset[j])
    );
  end

  always_comb begin
    s2_mag = '0;
    for (int j = 0; j < BeatSamples; j++) begin
      s2_mag = s2_mag | word_magnitude(s2_word_q[j].i) | word_magnitude(s2_word_q[j].q);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_write_q <= 1'b0;
      s3_end_q   <= 1'b0;
      s3_fail_q  <= 1'b0;
    end else begin
      s3_write_q <= s2_write_q;
      s3_end_q   <= s2_end_q;
      s3_fail_q  <= s2_end_q && s2_fail_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) begin
      s3_ctx_q    <= s2_ctx_q;
      s3_mag_q    <= s2_mag;
      s3_buffer_q <= ctx_buffer_q[s2_ctx_q];
      s3_bank_q   <= s2_bank;
      s3_offset_q <= s2_offset;
      s3_word_q   <= s2_word_q;
    end
  end

  always_comb begin
    write_o = '0;
    write_o.buffer = s3_buffer_q;
    for (int j = 0; j < BeatSamples; j++) begin
      write_o.lanes[j].valid  = s3_write_q;
      write_o.lanes[j].bank   = s3_bank_q[j];
      write_o.lanes[j].offset = s3_offset_q[j];
      write_o.lanes[j].data   = s3_word_q[j];
    end
  end

  // a failed job gives its buffer back once its last beat has passed the write stage
  assign release_valid_o  = s3_end_q && s3_fail_q;
  assign release_buffer_o = ctx_buffer_q[s3_ctx_q];

  // head of the queue
  ppl_planned_t head_job;

  assign head_job = ctx_job_q[head_q];
  assign loaded_valid_o = ctx_valid_q[head_q] && ctx_loaded_q[head_q];
  assign token_valid_o = ctx_valid_q[head_q] && (ctx_rejected_q[head_q] || ctx_failed_q[head_q]);

  always_comb begin
    loaded_o.job       = head_job.job;
    loaded_o.plan      = head_job.plan;
    loaded_o.buffer    = ctx_buffer_q[head_q];
    loaded_o.peak      = ctx_peak_q[head_q];

    token_o            = '0;
    token_o.seq        = head_job.job.seq;
    token_o.desc_index = head_job.job.desc_index;
    token_o.tag        = head_job.job.tag;
    token_o.error      = ctx_rejected_q[head_q] ? head_job.job.error : ErrLoad;
  end

  assign busy_o = (count_q != '0);

`ifndef SYNTHESIS
  // handshakes
  a_planned_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      planned_valid_i && !planned_ready_o |=> planned_valid_i && $stable(
      planned_i
  ));
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));
  a_claim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid_o && !claim_ready_i |=> claim_valid_o);
  a_loaded_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded_valid_o && !loaded_ready_i |=> loaded_valid_o && $stable(
      loaded_o
  ));
  a_token_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o && !token_ready_i |=> token_valid_o && $stable(
      token_o
  ));

  // read data belongs to a receiving context
  a_beat_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_data_valid_i |-> rd_data_ready_o && ctx_receiving_q[beat_ctx]);
  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && !beat_drop |->
      rd_data_i.last == (DmaBeatsWidth'(ctx_beat_q[beat_ctx]) + 1'b1 ==
      DmaBeatsWidth'(1) << (ctx_job_q[beat_ctx].plan.n_log2 - 4'(LaneShift))));

  // queue invariants
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Contexts));
  a_head_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(loaded_valid_o && token_valid_o));
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_o |-> ctx_claimed_q[s3_ctx_q] && !ctx_failed_q[s3_ctx_q]);

  if (Contexts < 1 || Contexts > (1 << DmaTagWidth)) begin : g_bad_contexts
    $error("ppl_load needs between one and 2^DmaTagWidth contexts");
  end
`endif

endmodule
