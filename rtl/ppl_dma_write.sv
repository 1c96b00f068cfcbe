module ppl_dma_write
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumWriters = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // AW, W and B channels
    output logic    aw_valid_o,
    input  logic    aw_ready_i,
    output axi_ax_t aw_o,
    output logic    w_valid_o,
    input  logic    w_ready_i,
    output axi_w_t  w_o,
    input  logic    b_valid_i,
    output logic    b_ready_o,
    // the ID is fixed and checked only in simulation, and response bit 0 never marks an error
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_b_t  b_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // clients
    input  logic           [NumWriters-1:0] req_valid_i,
    output logic           [NumWriters-1:0] req_ready_o,
    input  ppl_dma_req_t   [NumWriters-1:0] req_i,
    input  logic           [NumWriters-1:0] data_valid_i,
    output logic           [NumWriters-1:0] data_ready_o,
    input  ppl_dma_wdata_t [NumWriters-1:0] data_i,
    output logic           [NumWriters-1:0] done_valid_o,
    output ppl_dma_done_t                   done_o,

    output logic idle_o
);

  localparam int unsigned ClientWidth = (NumWriters > 1) ? $clog2(NumWriters) : 1;
  localparam int unsigned MaxWrites = Cfg.max_writes;
  localparam int unsigned BeatShift = $clog2(DataWidth / 8);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned BurstLenWidth = $clog2(MaxBurstBeats);
  localparam int unsigned LaneWidth = DataWidth / BeatSamples;
  localparam int unsigned LaneBytes = StrobeWidth / BeatSamples;
  localparam int unsigned LaneIndexWidth = $clog2(BeatSamples);
  localparam int unsigned LenWidth = 8;
  localparam int unsigned CacheWidth = 4;
  localparam int unsigned RecordsWidth = $clog2(MaxWrites + 2);
  localparam logic [RecordsWidth-1:0] FullRecords = RecordsWidth'(MaxWrites);
  localparam logic [CacheWidth-1:0] CacheBufferable = CacheWidth'('b0011);

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [LaneIndexWidth-1:0] lane_t;
  typedef logic [BeatSamples-1:0][LaneWidth-1:0] beat_t;
  typedef logic [BeatSamples-1:0][LaneBytes-1:0] strobe_t;

  // word of a span, as a bus beat of the span and a lane of that beat
  typedef struct packed {
    lane_t part;
    lane_t lane;
  } span_word_t;

  typedef struct packed {
    logic [BurstLenWidth-1:0] len;
    logic                     last;
  } burst_t;

  typedef struct packed {
    client_t                client;
    logic [DmaTagWidth-1:0] tag;
    logic                   last;
  } record_t;

  logic                              running_q;

  // transfer context
  logic                              busy_q;
  logic                              split_busy_q;
  client_t                           client_q;
  logic          [  DmaTagWidth-1:0] tag_q;
  logic          [   NumWriters-1:0] accept_grant;
  client_t                           accept_client;
  logic                              accept_enable;
  logic                              accept;

  // next burst
  logic          [BeatAddrWidth-1:0] split_addr;
  logic          [     LenWidth-1:0] split_len;
  logic                              split_last;
  logic                              split_wide;
  lane_t                             split_step;

  // address channel
  logic                              issue;
  logic                              aw_valid_q;
  logic          [BeatAddrWidth-1:0] aw_beat_addr_q;
  logic          [     LenWidth-1:0] aw_len_q;

  // data channel
  burst_t                            burst_in;
  burst_t                            burst_head;
  logic                              burst_ready;
  logic                              burst_valid;
  logic                              burst_pop;
  logic          [BurstLenWidth-1:0] w_beat_q;
  lane_t                             part_q;
  lane_t                             last_part;
  logic                              part_last;
  logic                              burst_end;
  logic                              w_free;
  logic                              w_load;
  logic                              w_valid_q;
  beat_t                             w_data_q;
  strobe_t                           w_strobe_q;
  logic                              w_last_q;
  logic          [  StrideWidth-1:0] accept_stride;
  lane_t                             accept_step;
  span_word_t    [  BeatSamples-1:0] lane_word_q;
  beat_t                             client_lanes;
  strobe_t                           client_strobes;
  beat_t                             bus_lanes;
  strobe_t                           bus_strobes;
  logic                              transfer_end;

  // response channel
  record_t                           record_in;
  record_t                           record_head;
  // the queue's own ready is read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic                              record_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              record_valid;
  logic          [ RecordsWidth-1:0] record_count;
  logic                              record_room;
  logic                              b_beat;
  logic                              b_error;
  logic                              error_q;
  logic          [   NumWriters-1:0] done_valid_q;
  ppl_dma_done_t                     done_q;

  // ready outputs stay low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // transfer selection
  assign accept_enable = running_q && !busy_q;
  assign accept = accept_enable && (req_valid_i != '0);
  assign req_ready_o = accept_enable ? accept_grant : '0;

  ppl_dma_arbiter #(
      .NumInputs(NumWriters)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(req_valid_i),
      .enable_i (accept_enable),
      .grant_o  (accept_grant),
      .index_o  (accept_client)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q       <= 1'b0;
      split_busy_q <= 1'b0;
      client_q     <= '0;
    end else begin
      if (accept) begin
        busy_q   <= 1'b1;
        client_q <= accept_client;
      end else if (transfer_end) begin
        busy_q <= 1'b0;
      end
      if (accept) begin
        split_busy_q <= 1'b1;
      end else if (issue && split_last) begin
        split_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_q <= '0;
    end else if (accept) begin
      tag_q <= req_i[accept_client].tag;
    end
  end

  ppl_dma_split u_split (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .load_i     (accept),
      .base_i     (req_i[accept_client].addr[AddrWidth-1:BeatShift]),
      .beats_i    (req_i[accept_client].beats),
      .stride_i   (req_i[accept_client].stride),
      .advance_i  (issue),
      .beat_addr_o(split_addr),
      .len_o      (split_len),
      .last_o     (split_last),
      .wide_o     (split_wide),
      .step_o     (split_step)
  );

  // burst issue
  // A B frees its record in its own cycle, so the AW register can present the next burst one
  // cycle after the B even with every record taken. The record queue has one spare entry
  // because the FIFO refuses a push while full, even in a cycle in which it pops.
  assign record_room = (record_count != FullRecords) || b_beat;
  assign issue = split_busy_q && (!aw_valid_q || aw_ready_i) && burst_ready && record_room;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q <= 1'b0;
    end else if (issue) begin
      aw_valid_q <= 1'b1;
    end else if (aw_ready_i) begin
      aw_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_beat_addr_q <= '0;
      aw_len_q       <= '0;
    end else if (issue) begin
      aw_beat_addr_q <= split_addr;
      aw_len_q       <= split_len;
    end
  end

  always_comb begin
    aw_o       = '0;
    aw_o.id    = IdWidth'(Cfg.write_id);
    aw_o.addr  = {aw_beat_addr_q, BeatShift'(0)};
    aw_o.len   = aw_len_q;
    aw_o.size  = BeatSize;
    aw_o.burst = BurstIncr;
    aw_o.cache = CacheBufferable;
  end

  assign aw_valid_o = aw_valid_q;

  // Both queues are written when the AW register is loaded, and W leaves through its own
  // register, so a W beat is presented two cycles after its AW is loaded at the earliest.
  assign burst_in.len = split_len[BurstLenWidth-1:0];
  assign burst_in.last = split_last;

  ppl_fifo #(
      .T    (burst_t),
      .Depth(MaxWrites)
  ) u_burst_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(issue),
      .ready_o(burst_ready),
      .data_i (burst_in),
      .valid_o(burst_valid),
      .ready_i(burst_pop),
      .data_o (burst_head),
      // fill level not needed, the ready output bounds the queue
      /* verilator lint_off PINCONNECTEMPTY */
      .count_o()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign record_in.client = client_q;
  assign record_in.tag = tag_q;
  assign record_in.last = split_last;

  ppl_fifo #(
      .T    (record_t),
      .Depth(MaxWrites + 1)
  ) u_record_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(issue),
      .ready_o(record_ready),
      .data_i (record_in),
      .valid_o(record_valid),
      .ready_i(b_beat),
      .data_o (record_head),
      .count_o(record_count)
  );

  // bus beats per client beat
  // A client beat of four samples spans exactly stride bus beats up to stride 4, and four
  // single-sample beats above.
  always_comb begin
    last_part = lane_t'(BeatSamples - 1);
    if (!split_wide) begin
      last_part = split_step - 1'b1;
    end
  end

  assign part_last = (part_q == last_part);
  assign burst_end = (w_beat_q == burst_head.len);

  // lane words of a transfer
  // Sample j of the client beat sits at word j * stride of the beat's span. Part i of a wide
  // beat carries sample i alone, at lane i * stride modulo 4. The words are registered with
  // the split's step, from the same rule, so that the steering does no arithmetic.
  assign accept_stride = req_i[accept_client].stride;
  assign accept_step = (accept_stride == '0) ? lane_t'(1) : accept_stride[LaneIndexWidth-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int j = 0; j < BeatSamples; j++) begin
        lane_word_q[j] <= span_word_t'(j);
      end
    end else if (accept) begin
      for (int j = 0; j < BeatSamples; j++) begin
        lane_word_q[j] <= span_word_t'(j) * span_word_t'(accept_step);
      end
    end
  end

  // lane steering
  assign client_lanes   = data_i[client_q].data;
  assign client_strobes = data_i[client_q].strb;

  always_comb begin
    bus_lanes   = '0;
    bus_strobes = '0;
    for (int j = 0; j < BeatSamples; j++) begin
      logic selected;
      if (split_wide) begin
        selected = (lane_t'(j) == part_q);
      end else begin
        selected = (lane_word_q[j].part == part_q);
      end
      if (selected) begin
        bus_lanes[lane_word_q[j].lane]   = client_lanes[j];
        bus_strobes[lane_word_q[j].lane] = client_strobes[j];
      end
    end
  end

  // write data register
  assign w_free = !w_valid_q || w_ready_i;
  assign w_load = burst_valid && data_valid_i[client_q] && w_free;
  assign burst_pop = w_load && burst_end;
  assign transfer_end = burst_pop && burst_head.last;

  always_comb begin
    data_ready_o = '0;
    data_ready_o[client_q] = burst_valid && w_free && part_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_beat_q  <= '0;
      part_q    <= '0;
      w_last_q  <= 1'b0;
    end else begin
      if (w_load) begin
        w_valid_q <= 1'b1;
      end else if (w_ready_i) begin
        w_valid_q <= 1'b0;
      end
      if (w_load) begin
        w_beat_q <= burst_end ? '0 : w_beat_q + 1'b1;
        part_q   <= part_last ? '0 : part_q + 1'b1;
        w_last_q <= burst_end;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_load) begin
      w_data_q   <= bus_lanes;
      w_strobe_q <= bus_strobes;
    end
  end

  assign w_valid_o = w_valid_q;
  assign w_o.data = w_data_q;
  assign w_o.strb = w_strobe_q;
  assign w_o.last = w_last_q;

  // write responses
  assign b_ready_o = record_valid;
  assign b_beat = b_valid_i && b_ready_o;
  assign b_error = b_i.resp[1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_q      <= 1'b0;
      done_valid_q <= '0;
    end else begin
      done_valid_q <= '0;
      if (b_beat) begin
        if (record_head.last) begin
          error_q <= 1'b0;
          done_valid_q[record_head.client] <= 1'b1;
        end else begin
          error_q <= error_q || b_error;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else if (b_beat && record_head.last) begin
      done_q.error <= error_q || b_error;
      done_q.tag   <= record_head.tag;
    end
  end

  assign done_valid_o = done_valid_q;
  assign done_o = done_q;
  assign idle_o = !busy_q && !record_valid && !w_valid_q && (done_valid_q == '0);

`ifndef SYNTHESIS
  for (genvar c = 0; c < NumWriters; c++) begin : g_client_checks
    a_request_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && !req_ready_o[c] |=> req_valid_i[c] && $stable(
        req_i[c]
    ));

    a_request_not_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && req_ready_o[c] |-> req_i[c].beats != '0);

    a_request_aligned :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        req_valid_i[c] && req_ready_o[c] |-> req_i[c].addr[BeatShift-1:0] == '0);

    a_data_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        data_valid_i[c] && !data_ready_o[c] |=> data_valid_i[c] && $stable(
        data_i[c]
    ));
  end

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o && !aw_ready_i |=> aw_valid_o && $stable(
      aw_o
  ));

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_valid_o && !w_ready_i |=> w_valid_o && $stable(
      w_o
  ));

  a_aw_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      aw_valid_o |-> int'(aw_o.addr[BeatShift+:BurstLenWidth]) + int'(aw_o.len) < MaxBurstBeats);

  a_client_last_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_load && part_last |-> data_i[client_q].last == (burst_end && burst_head.last));

  a_client_beat_whole :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_load && burst_end && burst_head.last |-> part_last);

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_load |-> busy_q && record_valid);

  a_w_strobed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      w_load && (split_wide || split_step != lane_t'(1)) |-> bus_strobes != '0);

  for (genvar j = 0; j < BeatSamples; j++) begin : g_lane_checks
    a_lane_word_agrees :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        lane_word_q[j] == span_word_t'(j * split_step));
  end

  a_b_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_i |-> record_valid);

  a_b_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i |-> b_i.id == IdWidth'(Cfg.write_id));

  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_i && !b_ready_o |=> b_valid_i && $stable(
      b_i
  ));

  a_issue_has_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> burst_ready && record_ready);

  a_records_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_count <= FullRecords);

  a_accept_when_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |-> !busy_q && !split_busy_q);

  a_split_within_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) split_busy_q |-> busy_q);

  a_data_ready_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(data_ready_o));

  a_done_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(done_valid_o));
`endif

endmodule
