module ppl_drain
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic          clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic          computed_valid_i,
    output logic          computed_ready_o,
    input  ppl_computed_t computed_i,

    // buffers
    output ppl_port_t                    read_o,
    input  ppl_rdata_t                   rdata_i,
    output logic                         release_valid_o,
    output logic       [BufferWidth-1:0] release_buffer_o,

    // sample writes
    output logic           wr_req_valid_o,
    input  logic           wr_req_ready_i,
    output ppl_dma_req_t   wr_req_o,
    output logic           wr_data_valid_o,
    input  logic           wr_data_ready_i,
    output ppl_dma_wdata_t wr_data_o,

    // job handed on after its last W beat
    output logic        result_valid_o,
    input  logic        result_ready_i,
    output ppl_result_t result_o,

    output logic busy_o
);

  // eight jobs cover the life of a 12-point job from intake to result at one beat a cycle
  localparam int unsigned Contexts = Cfg.drain_contexts;
  localparam int unsigned ContextWidth = $clog2(Contexts);
  // the fifo covers the credit loop of pop, hand-off and the four conversion stages
  localparam int unsigned FifoDepth = 16;
  // 64 positions ride out the bank clusters of the precoding sizes at four words a cycle
  localparam int unsigned WindowSlots = 64;
  localparam int unsigned PlanDepth = 2;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned LaneShift = $clog2(BeatSamples);
  localparam int unsigned SatEventWidth = $clog2(2 * BeatSamples + 1);
  localparam int unsigned JobEventWidth = MaxLog2N + 2;
  // latency of u_out_shift
  localparam int unsigned ShiftLatency = 2;

  typedef logic [ContextWidth-1:0] context_t;

  typedef struct packed {
    ppl_plan_t plan;
    context_t  context_id;
  } plan_entry_t;

  // job contexts, allocated at intake and freed in order when the result is taken
  logic [Contexts-1:0] valid_q;
  logic [Contexts-1:0] shift_known_q;
  logic [Contexts-1:0] requested_q;
  logic [Contexts-1:0] written_q;
  logic [Contexts-1:0] sat_done_q;
  logic [Contexts-1:0] peak_done_q;

  logic [SeqWidth-1:0] seq_q[Contexts];
  logic [RingIndexWidth-1:0] desc_index_q[Contexts];
  logic [TagWidth-1:0] tag_q[Contexts];
  logic [AddrWidth-1:0] addr_q[Contexts];
  logic [StrideWidth-1:0] stride_q[Contexts];
  logic [DmaBeatsWidth-1:0] beats_q[Contexts];
  logic [BufferWidth-1:0] buffer_q[Contexts];
  logic inverse_q[Contexts];
  ppl_mode_e mode_q[Contexts];
  logic [OutputShiftWidth-1:0] fixed_shift_q[Contexts];
  logic signed [ShiftWidth-1:0] shift_q[Contexts];
  logic signed [ExpWidth-1:0] exponent_q[Contexts];
  logic [SatWidth-1:0] sat_q[Contexts];
  logic [MagWidth-1:0] peak_q[Contexts];

  context_t alloc_q;
  context_t request_q;
  context_t write_q;
  context_t peak_context_q;
  context_t oldest_q;

  // intake
  logic accept;
  logic plan_ready;

  assign computed_ready_o = !valid_q[alloc_q] && plan_ready;
  assign accept = computed_valid_i && computed_ready_o;

  // output shift from the range of the final words, and the exponent that goes with it
  logic range_shift_valid;
  logic signed [ShiftWidth-1:0] range_shift;
  context_t [ShiftLatency-1:0] shift_context_q;
  context_t shift_context;
  logic signed [ShiftWidth-1:0] shift;

  ppl_bfp_out_shift u_out_shift (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (accept),
      .range_i  (computed_i.range),
      .inverse_i(computed_i.job.inverse),
      .valid_o  (range_shift_valid),
      .shift_o  (range_shift)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shift_context_q <= '0;
    end else begin
      shift_context_q <= {shift_context_q[ShiftLatency-2:0], alloc_q};
    end
  end

  assign shift_context = shift_context_q[ShiftLatency-1];

  always_comb begin
    unique case (mode_q[shift_context])
      ModeFixed: shift = ShiftWidth'(fixed_shift_q[shift_context]);
      ModeUnscaled: shift = '0;
      default: shift = range_shift;
    endcase
  end


  // jobs waiting for the index generator, passed straight on when it is free
  plan_entry_t plan_in;
  plan_entry_t plan_out;
  plan_entry_t index_job;
  logic plan_valid;
  logic plan_pop;
  logic plan_push;
  logic index_job_valid;
  logic index_job_ready;
  // the fill level is not needed, the ready output bounds the queue
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(PlanDepth+1)-1:0] plan_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign plan_in = '{plan: computed_i.plan, context_id: alloc_q};
  assign index_job_valid = plan_valid || accept;
  assign index_job = plan_valid ? plan_out : plan_in;
  assign plan_pop = plan_valid && index_job_ready;
  assign plan_push = accept && (plan_valid || !index_job_ready);

  ppl_fifo #(
      .T    (plan_entry_t),
      .Depth(PlanDepth)
  ) u_plan_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(plan_push),
      .ready_o(plan_ready),
      .data_i (plan_in),
      .valid_o(plan_valid),
      .ready_i(plan_pop),
      .data_o (plan_out),
      .count_o(plan_count)
  );

  // storage index of every output position
  logic index_valid;
  logic index_ready;
  logic [BeatSamples-1:0][BankWidth-1:0] index_bank;
  logic [BeatSamples-1:0][OffsetWidth-1:0] index_offset;
  context_t index_context;
  logic index_last;

  ppl_drain_index #(
      .ContextWidth(ContextWidth)
  ) u_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .job_valid_i(index_job_valid),
      .job_ready_o(index_job_ready),
      .plan_i     (index_job.plan),
      .context_i  (index_job.context_id),
      .valid_o    (index_valid),
      .ready_i    (index_ready),
      .bank_o     (index_bank),
      .offset_o   (index_offset),
      .context_o  (index_context),
      .last_o     (index_last)
  );

  // out-of-order reads into the reorder window
  context_t read_context;
  logic hand_off_valid;
  logic hand_off_ready;
  logic hand_off;
  ppl_word_t [BeatSamples-1:0] hand_off_words;
  context_t hand_off_context;
  logic hand_off_last;

  ppl_drain_window #(
      .Slots       (WindowSlots),
      .ContextWidth(ContextWidth)
  ) u_window (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .insert_valid_i  (index_valid),
      .insert_ready_o  (index_ready),
      .insert_bank_i   (index_bank),
      .insert_offset_i (index_offset),
      .insert_context_i(index_context),
      .insert_last_i   (index_last),
      .read_context_o  (read_context),
      .read_buffer_i   (buffer_q[read_context]),
      .read_o          (read_o),
      .rdata_i         (rdata_i),
      .done_valid_o    (release_valid_o),
      .done_buffer_o   (release_buffer_o),
      .beat_valid_o    (hand_off_valid),
      .beat_ready_i    (hand_off_ready),
      .beat_words_o    (hand_off_words),
      .beat_context_o  (hand_off_context),
      .beat_last_o     (hand_off_last)
  );

  // beats go to the conversion once their shift is known and the fifo has a credit for them
  logic [CreditWidth-1:0] credit_q;
  logic pop;

  assign hand_off_ready = (credit_q != '0) && shift_known_q[hand_off_context];
  assign hand_off = hand_off_valid && hand_off_ready;
  assign pop = wr_data_valid_o && wr_data_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(FifoDepth);
    end else if (hand_off && !pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (pop && !hand_off) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // output conversion
  logic convert_valid;
  logic convert_last;
  context_t convert_context;
  ppl_sample_t [BeatSamples-1:0] convert_samples;
  logic [2*BeatSamples-1:0] convert_sat;

  ppl_drain_convert #(
      .ContextWidth(ContextWidth)
  ) u_convert (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (hand_off),
      .last_i   (hand_off_last),
      .context_i(hand_off_context),
      .inverse_i(inverse_q[hand_off_context]),
      .shift_i  (shift_q[hand_off_context]),
      .words_i  (hand_off_words),
      .valid_o  (convert_valid),
      .last_o   (convert_last),
      .context_o(convert_context),
      .samples_o(convert_samples),
      .sat_o    (convert_sat)
  );

  // output fifo, a job's beats wait for its write request
  ppl_dma_wdata_t fifo_in;
  logic fifo_valid;
  logic write_open;
  // the fill level and ready are read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_ready;
  logic [CreditWidth-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{data: convert_samples, strb: '1, last: convert_last};
  assign write_open = requested_q[write_q];

  ppl_fifo #(
      .T    (ppl_dma_wdata_t),
      .Depth(FifoDepth)
  ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(convert_valid),
      .ready_o(fifo_ready),
      .data_i (fifo_in),
      .valid_o(fifo_valid),
      .ready_i(wr_data_ready_i && write_open),
      .data_o (wr_data_o),
      .count_o(fifo_count)
  );

  assign wr_data_valid_o = fifo_valid && write_open;

  // write requests in job order
  assign wr_req_valid_o  = valid_q[request_q] && !requested_q[request_q];

  always_comb begin
    wr_req_o.addr   = addr_q[request_q];
    wr_req_o.beats  = beats_q[request_q];
    wr_req_o.stride = stride_q[request_q];
    wr_req_o.tag    = DmaTagWidth'(seq_q[request_q]);
  end

  // saturation events, held at the counter's maximum
  logic sat_valid_q;
  logic sat_last_q;
  context_t sat_context_q;
  logic [SatEventWidth-1:0] sat_events_q;
  logic [JobEventWidth-1:0] job_events_q;
  logic [JobEventWidth-1:0] job_events;
  logic total_valid_q;
  context_t total_context_q;
  logic [JobEventWidth-1:0] total_events_q;
  logic [SatWidth:0] sat_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_valid_q     <= 1'b0;
      sat_last_q      <= 1'b0;
      total_valid_q   <= 1'b0;
      job_events_q    <= '0;
      sat_events_q    <= '0;
      sat_context_q   <= '0;
      total_events_q  <= '0;
      total_context_q <= '0;
    end else begin
      sat_valid_q   <= convert_valid;
      sat_last_q    <= convert_valid && convert_last;
      total_valid_q <= sat_valid_q && sat_last_q;
      if (sat_valid_q) begin
        job_events_q <= sat_last_q ? '0 : job_events;
      end
      if (convert_valid) begin
        sat_events_q  <= SatEventWidth'($countones(convert_sat));
        sat_context_q <= convert_context;
      end
      if (sat_valid_q && sat_last_q) begin
        total_events_q  <= job_events;
        total_context_q <= sat_context_q;
      end
    end
  end

  assign job_events = job_events_q + JobEventWidth'(sat_events_q);

  assign sat_sum = (SatWidth + 1)'(sat_q[total_context_q]) + (SatWidth + 1)'(total_events_q);


  // peak magnitude of the output
  logic peak_done;
  logic [MagWidth-1:0] peak;

  ppl_drain_peak u_peak (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (convert_valid),
      .last_i   (convert_last),
      .samples_i(convert_samples),
      .done_o   (peak_done),
      .peak_o   (peak)
  );

  always_ff @(posedge clk_i) begin
    if (peak_done) begin
      peak_q[peak_context_q] <= peak;
    end
  end

  // context setup
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned index = 0; index < Contexts; index++) begin
        seq_q[index]         <= '0;
        desc_index_q[index]  <= '0;
        tag_q[index]         <= '0;
        addr_q[index]        <= '0;
        stride_q[index]      <= '0;
        beats_q[index]       <= '0;
        buffer_q[index]      <= '0;
        inverse_q[index]     <= 1'b0;
        mode_q[index]        <= ModeDynamic;
        fixed_shift_q[index] <= '0;
        shift_q[index]       <= '0;
      end
    end else begin
      if (accept) begin
        seq_q[alloc_q]         <= computed_i.job.seq;
        desc_index_q[alloc_q]  <= computed_i.job.desc_index;
        tag_q[alloc_q]         <= computed_i.job.tag;
        addr_q[alloc_q]        <= computed_i.job.dst_addr;
        stride_q[alloc_q]      <= computed_i.job.dst_stride;
        beats_q[alloc_q]       <= DmaBeatsWidth'(computed_i.plan.size >> LaneShift);
        buffer_q[alloc_q]      <= computed_i.buffer;
        inverse_q[alloc_q]     <= computed_i.job.inverse;
        mode_q[alloc_q]        <= computed_i.job.mode;
        fixed_shift_q[alloc_q] <= computed_i.job.schedule[OutShiftLsb+:OutputShiftWidth];
      end
      if (range_shift_valid) begin
        shift_q[shift_context] <= shift;
      end
    end
  end

  // context statistics
  always_ff @(posedge clk_i) begin
    if (accept) begin
      exponent_q[alloc_q] <= computed_i.exponent;
      sat_q[alloc_q]      <= computed_i.sat_count;
    end

    // a context being set up is never the one being allocated
    if (range_shift_valid) begin
      exponent_q[shift_context] <= exponent_q[shift_context] + ExpWidth'(shift);
    end
    if (total_valid_q) begin
      sat_q[total_context_q] <= sat_sum[SatWidth] ? '1 : sat_sum[SatWidth-1:0];
    end
  end

  // context flags and pointers
  logic result_taken;
  logic write_final;

  assign write_final  = pop && wr_data_o.last;
  assign result_taken = result_valid_o && result_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q        <= '0;
      shift_known_q  <= '0;
      requested_q    <= '0;
      written_q      <= '0;
      sat_done_q     <= '0;
      peak_done_q    <= '0;
      alloc_q        <= '0;
      request_q      <= '0;
      write_q        <= '0;
      peak_context_q <= '0;
      oldest_q       <= '0;
    end else begin
      if (accept) begin
        valid_q[alloc_q] <= 1'b1;
        alloc_q          <= alloc_q + 1'b1;
      end
      if (range_shift_valid) begin
        shift_known_q[shift_context] <= 1'b1;
      end
      if (wr_req_valid_o && wr_req_ready_i) begin
        requested_q[request_q] <= 1'b1;
        request_q              <= request_q + 1'b1;
      end
      if (write_final) begin
        written_q[write_q] <= 1'b1;
        write_q            <= write_q + 1'b1;
      end
      if (total_valid_q) begin
        sat_done_q[total_context_q] <= 1'b1;
      end
      if (peak_done) begin
        peak_done_q[peak_context_q] <= 1'b1;
        peak_context_q              <= peak_context_q + 1'b1;
      end
      if (result_taken) begin
        valid_q[oldest_q]       <= 1'b0;
        shift_known_q[oldest_q] <= 1'b0;
        requested_q[oldest_q]   <= 1'b0;
        written_q[oldest_q]     <= 1'b0;
        sat_done_q[oldest_q]    <= 1'b0;
        peak_done_q[oldest_q]   <= 1'b0;
        oldest_q                <= oldest_q + 1'b1;
      end
    end
  end

  // result
  assign result_valid_o = valid_q[oldest_q] && written_q[oldest_q] && sat_done_q[oldest_q] &&
      peak_done_q[oldest_q];

  always_comb begin
    result_o            = '0;
    result_o.seq        = seq_q[oldest_q];
    result_o.desc_index = desc_index_q[oldest_q];
    result_o.tag        = tag_q[oldest_q];
    result_o.error      = ErrNone;
    result_o.exponent   = exponent_q[oldest_q];
    result_o.peak       = peak_q[oldest_q];
    result_o.sat_count  = sat_q[oldest_q];
  end

  assign busy_o = (valid_q != '0);

`ifndef SYNTHESIS
  // handshakes
  a_computed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      computed_valid_i && !computed_ready_o |=> computed_valid_i && $stable(
      computed_i
  ));
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));
  a_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));
  a_result_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o && !result_ready_i |=> result_valid_o && $stable(
      result_o
  ));

  // fifo and credits
  a_plan_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) plan_push |-> plan_ready);
  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) convert_valid |-> fifo_ready);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(FifoDepth));

  // every stage works on a live context, in order
  a_shift_before_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand_off_valid |-> valid_q[hand_off_context] && shift_known_q[hand_off_context]);
  a_shift_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      range_shift_valid |-> valid_q[shift_context] && !shift_known_q[shift_context]);
  a_write_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fifo_valid |-> valid_q[write_q] && !written_q[write_q]);
  a_stats_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_done |-> valid_q[peak_context_q] && !peak_done_q[peak_context_q]);
  a_totals_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      total_valid_q |-> valid_q[total_context_q] && !sat_done_q[total_context_q]);
  a_convert_in_write_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      convert_valid && (fifo_count == '0) |-> convert_context == write_q);

  // the drain empties with every credit back
  a_credits_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !busy_o |-> credit_q == CreditWidth'(FifoDepth) && fifo_count == '0);
`endif

endmodule
