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

    // seq of the oldest job whose completion record still owes its write response
    input logic [SeqWidth-1:0] owed_seq_i,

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
  localparam int unsigned WindowRows = 20;
  localparam int unsigned WindowCountWidth = $clog2(WindowRows + 1);

  typedef logic [ContextWidth-1:0] context_t;

  // contexts
  logic         [  Contexts-1:0]                  ctx_valid_q;
  logic         [  Contexts-1:0]                  ctx_rejected_q;
  logic         [  Contexts-1:0]                  ctx_claimed_q;
  logic         [  Contexts-1:0]                  ctx_issued_q;
  logic         [  Contexts-1:0]                  ctx_receiving_q;
  logic         [  Contexts-1:0]                  ctx_dropping_q;
  logic         [  Contexts-1:0]                  ctx_loaded_q;
  logic         [  Contexts-1:0]                  ctx_failed_q;
  logic         [  Contexts-1:0]                  ctx_fenced_q;
  logic         [  Contexts-1:0][  BeatWidth-1:0] ctx_beat_q;
  logic         [  Contexts-1:0][BufferWidth-1:0] ctx_buffer_q;
  logic         [  Contexts-1:0][  PeakWidth-1:0] ctx_peak_q;
  ppl_planned_t [  Contexts-1:0]                  ctx_job_q;

  context_t                                       head_q;
  context_t                                       tail_q;
  context_t                                       issue_q;
  logic         [CountWidth-1:0]                  count_q;

  logic                                           alloc;
  logic                                           dealloc;
  logic                                           claim_fire;
  logic                                           request_fire;
  logic                                           skip;
  logic                                           beat_fire;
  context_t                                       beat_ctx;
  logic                                           beat_drop;

  // beat as it travels to the window
  typedef struct packed {
    logic write;
    logic last;
    logic drop;
    ppl_word_t [BeatSamples-1:0] words;
  } beat_t;

  beat_t beat;
  logic map_valid;
  context_t map_ctx;
  beat_t map_beat;
  logic [BeatSamples-1:0][BankWidth-1:0] map_bank;
  logic [BeatSamples-1:0][OffsetWidth-1:0] map_offset;
  logic [PeakWidth-1:0] map_mag;
  logic retire_valid;
  context_t retire_ctx;
  logic retire_last;
  logic retire_fail;
  logic retire_end;
  logic [WindowCountWidth-1:0] reserved_q;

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
  assign claim_valid_o = issue_pending && !ctx_rejected_q[issue_q] && !ctx_claimed_q[issue_q] &&
      !ctx_fenced_q[issue_q];
  assign rd_req_valid_o = issue_pending && !ctx_rejected_q[issue_q] && ctx_claimed_q[issue_q];
  assign claim_fire = claim_valid_o && claim_ready_i;
  assign request_fire = rd_req_valid_o && rd_req_ready_i;

  always_comb begin
    rd_req_o.addr = ctx_job_q[issue_q].job.src_addr;
    rd_req_o.beats = DmaBeatsWidth'(ctx_job_q[issue_q].plan.size >> LaneShift);
    rd_req_o.stride = ctx_job_q[issue_q].job.src_stride;
    rd_req_o.tag = DmaTagWidth'(issue_q);
  end

  // read data
  // Every accepted beat holds a window row from acceptance until its row retires, so a full
  // window stops the bus before a beat could be lost in the map pipeline.
  assign rd_data_ready_o = |ctx_receiving_q && (reserved_q != WindowCountWidth'(WindowRows));
  assign beat_fire = rd_data_valid_i && rd_data_ready_o;
  assign beat_ctx = context_t'(rd_data_i.tag);
  assign beat_drop = rd_data_i.error || ctx_dropping_q[beat_ctx];

  // context state
  for (genvar c = 0; c < Contexts; c++) begin : g_ctx
    logic alloc_here;
    logic issue_here;
    logic beat_here;
    logic end_here;
    logic owed_here;

    assign alloc_here = alloc && (tail_q == context_t'(c));
    assign issue_here = issue_q == context_t'(c);
    assign beat_here  = beat_fire && (beat_ctx == context_t'(c));
    assign end_here   = retire_end && (retire_ctx == context_t'(c));
    assign owed_here  = ctx_job_q[c].job.seq != owed_seq_i;

    // A fenced job holds its claim, and so its read, until every earlier record has its write
    // response. The seq compare is exact because far fewer than 2^SeqWidth jobs are ever between
    // the load and the completion ring. The flag is registered, so it lags by one cycle, which
    // only holds a job longer.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_fenced_q[c] <= 1'b0;
      end else if (alloc_here) begin
        ctx_fenced_q[c] <= planned_i.job.fence && (planned_i.job.error == ErrNone) &&
            (planned_i.job.seq != owed_seq_i);
      end else begin
        ctx_fenced_q[c] <= ctx_fenced_q[c] && owed_here;
      end
    end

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
          ctx_loaded_q[c] <= !retire_fail;
          ctx_failed_q[c] <= retire_fail;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ctx_job_q[c]    <= '0;
        ctx_buffer_q[c] <= '0;
      end else begin
        if (alloc_here) begin
          ctx_job_q[c] <= planned_i;
        end
        if (issue_here && claim_fire) begin
          ctx_buffer_q[c] <= claim_buffer_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (alloc_here) begin
        ctx_peak_q[c] <= '0;
      end else if (map_valid && map_beat.write && (map_ctx == context_t'(c))) begin
        ctx_peak_q[c] <= ctx_peak_q[c] | map_mag;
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

  // widen, negate Q of inverse jobs
  always_comb begin
    beat.write = !beat_drop;
    beat.last  = rd_data_i.last;
    beat.drop  = beat_drop;
    for (int j = 0; j < BeatSamples; j++) begin
      ppl_sample_t sample;
      sample = rd_data_i.data[j*$bits(ppl_sample_t)+:$bits(ppl_sample_t)];
      beat.words[j].i = WordWidth'(sample.i);
      beat.words[j].q = ctx_job_q[beat_ctx].job.inverse ? -WordWidth'(sample.q) :
          WordWidth'(sample.q);
    end
  end

  // storage index and bank of every lane
  ppl_plan_t [Contexts-1:0] ctx_plans;
  logic [Contexts-1:0] ctx_clear;

  for (genvar c = 0; c < Contexts; c++) begin : g_plans
    assign ctx_plans[c] = ctx_job_q[c].plan;
    assign ctx_clear[c] = alloc && (tail_q == context_t'(c));
  end

  ppl_load_map #(
      .Contexts    (Contexts),
      .ContextWidth(ContextWidth),
      .payload_t   (beat_t)
  ) u_map (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .plans_i       (ctx_plans),
      .clear_i       (ctx_clear),
      .beat_valid_i  (beat_fire),
      .beat_ctx_i    (beat_ctx),
      .beat_payload_i(beat),
      .valid_o       (map_valid),
      .ctx_o         (map_ctx),
      .payload_o     (map_beat),
      .bank_o        (map_bank),
      .offset_o      (map_offset)
  );

  // beat peak
  always_comb begin
    map_mag = '0;
    for (int j = 0; j < BeatSamples; j++) begin
      map_mag = map_mag | word_magnitude(map_beat.words[j].i) | word_magnitude(map_beat.words[j].q);
    end
  end

  // write window
  ppl_lane_t [BeatSamples-1:0] entry_lanes;

  always_comb begin
    for (int j = 0; j < BeatSamples; j++) begin
      entry_lanes[j].valid  = map_beat.write;
      entry_lanes[j].bank   = map_bank[j];
      entry_lanes[j].offset = map_offset[j];
      entry_lanes[j].data   = map_beat.words[j];
    end
  end

  ppl_load_window #(
      .Rows        (WindowRows),
      .ContextWidth(ContextWidth)
  ) u_window (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_valid_i (map_valid),
      .entry_buffer_i(ctx_buffer_q[map_ctx]),
      .entry_ctx_i   (map_ctx),
      .entry_last_i  (map_beat.last),
      .entry_fail_i  (map_beat.last && map_beat.drop),
      .entry_lanes_i (entry_lanes),
      .write_o       (write_o),
      .retire_valid_o(retire_valid),
      .retire_ctx_o  (retire_ctx),
      .retire_last_o (retire_last),
      .retire_fail_o (retire_fail)
  );

  assign retire_end = retire_valid && retire_last;

  // rows held by beats in the map pipeline or the window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reserved_q <= '0;
    end else if (beat_fire && !retire_valid) begin
      reserved_q <= reserved_q + 1'b1;
    end else if (retire_valid && !beat_fire) begin
      reserved_q <= reserved_q - 1'b1;
    end
  end

  // a failed job gives its buffer back once its last row has left the window
  assign release_valid_o  = retire_end && retire_fail;
  assign release_buffer_o = ctx_buffer_q[retire_ctx];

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
      rd_data_valid_i |-> ctx_receiving_q[beat_ctx]);
  a_beat_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_fire && !beat_drop |->
      rd_data_i.last == (DmaBeatsWidth'(ctx_beat_q[beat_ctx]) + 1'b1 ==
      DmaBeatsWidth'(ctx_job_q[beat_ctx].plan.size >> LaneShift)));

  // queue invariants
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Contexts));
  a_head_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(loaded_valid_o && token_valid_o));
  a_release_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_o |-> ctx_claimed_q[retire_ctx] && !ctx_failed_q[retire_ctx]);
  a_fence_respected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      claim_valid_o && ctx_job_q[issue_q].job.fence |-> ctx_job_q[issue_q].job.seq == owed_seq_i);
  a_reserved_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      reserved_q <= WindowCountWidth'(WindowRows));

  if (Contexts < 1 || Contexts > (1 << DmaTagWidth)) begin : g_bad_contexts
    $error("ppl_load needs between one and 2^DmaTagWidth contexts");
  end
`endif

endmodule
