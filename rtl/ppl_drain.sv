module ppl_drain
  import ppl_pkg::*;
#(
    // nothing in the configuration sizes the drain
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_cfg_t Cfg = DefaultCfg
    /* verilator lint_on UNUSEDPARAM */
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

  // the fifo covers the credit loop of pop, hand-off and the four conversion stages
  localparam int unsigned FifoDepth = 16;
  // 64 positions ride out the bank clusters of the precoding sizes at four words a cycle
  localparam int unsigned WindowSlots = 64;
  localparam int unsigned CreditWidth = $clog2(FifoDepth + 1);
  localparam int unsigned BeatWidth = IndexWidth - $clog2(BeatSamples);
  localparam int unsigned LaneShift = $clog2(BeatSamples);
  localparam int unsigned SatEventWidth = $clog2(2 * BeatSamples + 1);
  localparam int unsigned OutShiftLsb = 24;
  localparam int unsigned OutShiftWidth = 4;

  typedef enum logic [1:0] {
    StateIdle,
    StateShift,
    StateRun,
    StateDone
  } state_e;

  state_e state_q;
  // the job is held whole, and synthesis trims the fields the drain never reads
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_computed_t job_q;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [DmaBeatsWidth-1:0] beats;
  logic signed [ShiftWidth-1:0] shift_q;
  logic signed [ExpWidth-1:0] exponent_q;
  logic [BeatWidth-1:0] last_beat_q;

  // job intake
  assign computed_ready_o = (state_q == StateIdle);

  always_ff @(posedge clk_i) begin
    if (computed_valid_i && computed_ready_o) begin
      job_q <= computed_i;
    end
  end

  assign beats = DmaBeatsWidth'(job_q.plan.size >> LaneShift);

  // output shift from the range of the final words
  logic start_q;
  logic range_shift_valid;
  logic signed [ShiftWidth-1:0] range_shift;
  logic signed [ShiftWidth-1:0] shift;
  logic setup_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
    end else begin
      start_q <= computed_valid_i && computed_ready_o;
    end
  end

  ppl_bfp_out_shift u_out_shift (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (start_q),
      .range_i  (job_q.range),
      .inverse_i(job_q.job.inverse),
      .valid_o  (range_shift_valid),
      .shift_o  (range_shift)
  );

  always_comb begin
    unique case (job_q.job.mode)
      ModeFixed: shift = ShiftWidth'(job_q.job.schedule[OutShiftLsb+:OutShiftWidth]);
      ModeUnscaled: shift = '0;
      default: shift = range_shift;
    endcase
  end

  assign setup_done = (state_q == StateShift) && range_shift_valid;

  always_ff @(posedge clk_i) begin
    if (start_q) begin
      last_beat_q <= BeatWidth'(beats - 1'b1);
    end
    if (setup_done) begin
      shift_q <= shift;
    end
    if (state_q == StateRun) begin
      exponent_q <= job_q.exponent + ExpWidth'(shift_q);
    end
  end

  // control state
  logic request_pending_q;
  logic request_sent_q;
  logic reading_q;
  logic inserted_all_q;
  logic [BeatWidth-1:0] insert_beat_q;
  logic [BeatWidth-1:0] beat_q;
  logic [CreditWidth-1:0] credit_q;
  logic insert;
  logic insert_final;
  logic window_idle;
  logic hand_off_valid;
  logic hand_off_ready;
  logic hand_off;
  logic write_final;
  logic pop;
  logic stats_done;
  logic sat_done_q;

  assign pop = wr_data_valid_o && wr_data_ready_i;
  assign write_final = pop && wr_data_o.last;
  assign insert_final = insert && (insert_beat_q == last_beat_q);

  // beats go to the conversion only once the shift is known and the fifo has a credit for them
  assign hand_off_ready = (state_q == StateRun) && (credit_q != '0);
  assign hand_off = hand_off_valid && hand_off_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q           <= StateIdle;
      request_pending_q <= 1'b0;
      request_sent_q    <= 1'b0;
    end else begin
      unique case (state_q)
        StateIdle: begin
          if (computed_valid_i) begin
            state_q <= StateShift;
          end
        end
        StateShift: begin
          if (range_shift_valid) begin
            state_q           <= StateRun;
            request_pending_q <= 1'b1;
          end
        end
        StateRun: begin
          if (write_final) begin
            request_sent_q <= 1'b0;
          end
          if (!request_pending_q && !request_sent_q && !reading_q && stats_done) begin
            state_q <= StateDone;
          end
        end
        StateDone: begin
          if (result_ready_i) begin
            state_q <= StateIdle;
          end
        end
        default: state_q <= StateIdle;
      endcase

      if (wr_req_valid_o && wr_req_ready_i) begin
        request_pending_q <= 1'b0;
        request_sent_q    <= 1'b1;
      end
    end
  end

  // reads run from the job start until every position is back in the window
  logic release_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reading_q      <= 1'b0;
      inserted_all_q <= 1'b0;
      insert_beat_q  <= '0;
      release_q      <= 1'b0;
    end else begin
      release_q <= 1'b0;
      if (start_q) begin
        reading_q      <= 1'b1;
        inserted_all_q <= 1'b0;
        insert_beat_q  <= '0;
      end else begin
        if (insert) begin
          insert_beat_q <= insert_beat_q + 1'b1;
        end
        if (insert_final) begin
          inserted_all_q <= 1'b1;
        end
        if (reading_q && inserted_all_q && window_idle) begin
          reading_q <= 1'b0;
          release_q <= 1'b1;
        end
      end
    end
  end

  assign release_valid_o  = release_q;
  assign release_buffer_o = job_q.buffer;

  // beats handed to the conversion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      beat_q <= '0;
    end else if (start_q) begin
      beat_q <= '0;
    end else if (hand_off) begin
      beat_q <= beat_q + 1'b1;
    end
  end

  // credits count free fifo entries not yet promised to a beat in the conversion
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(FifoDepth);
    end else if (hand_off && !pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (pop && !hand_off) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // write request
  assign wr_req_valid_o = request_pending_q;

  always_comb begin
    wr_req_o.addr = job_q.job.dst_addr;
    wr_req_o.beats = beats;
    wr_req_o.stride = job_q.job.dst_stride;
    wr_req_o.tag = DmaTagWidth'(job_q.job.seq);
  end

  // storage index of every output position
  logic insert_valid;
  logic insert_ready;
  logic [BeatSamples-1:0][BankWidth-1:0] insert_bank;
  logic [BeatSamples-1:0][OffsetWidth-1:0] insert_offset;

  ppl_drain_index u_index (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .start_i    (start_q),
      .plan_i     (job_q.plan),
      .last_beat_i(last_beat_q),
      .valid_o    (insert_valid),
      .ready_i    (insert_ready),
      .bank_o     (insert_bank),
      .offset_o   (insert_offset)
  );

  // out-of-order reads into the reorder window
  ppl_word_t [BeatSamples-1:0] hand_off_words;

  assign insert = insert_valid && insert_ready;

  ppl_drain_window #(
      .Slots(WindowSlots)
  ) u_window (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .buffer_i       (job_q.buffer),
      .insert_valid_i (insert_valid),
      .insert_ready_o (insert_ready),
      .insert_bank_i  (insert_bank),
      .insert_offset_i(insert_offset),
      .read_o         (read_o),
      .rdata_i        (rdata_i),
      .beat_valid_o   (hand_off_valid),
      .beat_ready_i   (hand_off_ready),
      .beat_words_o   (hand_off_words),
      .idle_o         (window_idle)
  );

  // output conversion
  logic convert_valid;
  logic convert_last;
  ppl_sample_t [BeatSamples-1:0] convert_samples;
  logic [2*BeatSamples-1:0] convert_sat;

  ppl_drain_convert u_convert (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .valid_i  (hand_off),
      .last_i   (beat_q == last_beat_q),
      .inverse_i(job_q.job.inverse),
      .shift_i  (shift_q),
      .words_i  (hand_off_words),
      .valid_o  (convert_valid),
      .last_o   (convert_last),
      .samples_o(convert_samples),
      .sat_o    (convert_sat)
  );

  // output fifo
  ppl_dma_wdata_t fifo_in;
  logic fifo_valid;
  // the fill level and ready are read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_ready;
  logic [CreditWidth-1:0] fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign fifo_in = '{data: convert_samples, strb: '1, last: convert_last};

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
      .ready_i(wr_data_ready_i && request_sent_q),
      .data_o (wr_data_o),
      .count_o(fifo_count)
  );

  assign wr_data_valid_o = fifo_valid && request_sent_q;

  // saturation events, held at the counter's maximum
  logic sat_valid_q;
  logic sat_last_q;
  logic [SatEventWidth-1:0] sat_events_q;
  logic [SatWidth-1:0] sat_count_q;
  logic [SatWidth:0] sat_sum;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_valid_q <= 1'b0;
      sat_last_q  <= 1'b0;
    end else begin
      sat_valid_q <= convert_valid;
      sat_last_q  <= convert_valid && convert_last;
    end
  end

  always_ff @(posedge clk_i) begin
    if (convert_valid) begin
      sat_events_q <= SatEventWidth'($countones(convert_sat));
    end
  end

  assign sat_sum = (SatWidth + 1)'(sat_count_q) + (SatWidth + 1)'(sat_events_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_count_q <= '0;
      sat_done_q  <= 1'b0;
    end else if (setup_done) begin
      sat_count_q <= job_q.sat_count;
      sat_done_q  <= 1'b0;
    end else if (sat_valid_q) begin
      sat_count_q <= sat_sum[SatWidth] ? '1 : sat_sum[SatWidth-1:0];
      if (sat_last_q) begin
        sat_done_q <= 1'b1;
      end
    end
  end

  // peak magnitude of the output
  logic peak_done;
  logic [MagWidth-1:0] peak;

  ppl_drain_peak u_peak (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .clear_i  (setup_done),
      .valid_i  (convert_valid),
      .last_i   (convert_last),
      .samples_i(convert_samples),
      .done_o   (peak_done),
      .peak_o   (peak)
  );

  assign stats_done = sat_done_q && peak_done;

  // result
  assign result_valid_o = (state_q == StateDone);

  always_comb begin
    result_o            = '0;
    result_o.seq        = job_q.job.seq;
    result_o.desc_index = job_q.job.desc_index;
    result_o.tag        = job_q.job.tag;
    result_o.error      = ErrNone;
    result_o.exponent   = exponent_q;
    result_o.peak       = peak;
    result_o.sat_count  = sat_count_q;
  end

  assign busy_o = (state_q != StateIdle);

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
  a_fifo_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) convert_valid |-> fifo_ready);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(FifoDepth));

  // reads are over before the job can finish
  a_release_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_valid_o |-> !reading_q);
  a_last_beat_inserted :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      hand_off && (beat_q == last_beat_q) |-> inserted_all_q);

  // the job finishes with every credit back
  a_credits_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_o |-> credit_q == CreditWidth'(FifoDepth) && fifo_count == '0);
`endif

endmodule
