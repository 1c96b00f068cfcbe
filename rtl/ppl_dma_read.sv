module ppl_dma_read
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter int unsigned NumReaders = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // AR and R channels
    output logic    ar_valid_o,
    input  logic    ar_ready_i,
    output axi_ax_t ar_o,
    input  logic    r_valid_i,
    output logic    r_ready_o,
    // the ID is fixed and checked only in simulation, and response bit 0 never marks an error
    /* verilator lint_off UNUSEDSIGNAL */
    input  axi_r_t  r_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // clients
    input  logic           [NumReaders-1:0] req_valid_i,
    output logic           [NumReaders-1:0] req_ready_o,
    input  ppl_dma_req_t   [NumReaders-1:0] req_i,
    output logic           [NumReaders-1:0] data_valid_o,
    input  logic           [NumReaders-1:0] data_ready_i,
    output ppl_dma_rdata_t                  data_o,

    output logic idle_o
);

  localparam int unsigned ClientWidth = (NumReaders > 1) ? $clog2(NumReaders) : 1;
  localparam int unsigned MaxReads = Cfg.max_reads;
  localparam int unsigned SlotWidth = (MaxReads > 1) ? $clog2(MaxReads) : 1;
  localparam int unsigned CountWidth = $clog2(MaxReads + 1);
  localparam int unsigned BeatShift = $clog2(DataWidth / 8);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned LaneWidth = DataWidth / BeatSamples;
  localparam int unsigned LaneIndexWidth = $clog2(BeatSamples);
  localparam int unsigned FillWidth = LaneIndexWidth + 1;
  localparam logic [SlotWidth-1:0] LastSlot = SlotWidth'(MaxReads - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(MaxReads);
  localparam logic [FillWidth-1:0] FullBeat = FillWidth'(BeatSamples);
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef logic [ClientWidth-1:0] client_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [CountWidth-1:0] count_t;
  typedef logic [LaneIndexWidth-1:0] lane_t;
  typedef logic [BeatSamples-1:0][LaneWidth-1:0] beat_t;
  typedef logic [BeatSamples-2:0][LaneWidth-1:0] held_t;

  typedef struct packed {
    logic  wide;
    lane_t step;
  } stride_t;

  logic                                           running_q;

  // transfer contexts
  logic    [   NumReaders-1:0]                    busy_q;
  logic    [   NumReaders-1:0][  DmaTagWidth-1:0] tag_q;
  logic    [   NumReaders-1:0]                    load;

  // next burst of each context
  logic    [   NumReaders-1:0][BeatAddrWidth-1:0] split_addr;
  logic    [   NumReaders-1:0][              7:0] split_len;
  logic    [   NumReaders-1:0]                    split_last;
  stride_t [   NumReaders-1:0]                    split_stride;

  // issue
  logic    [   NumReaders-1:0]                    issue_request;
  logic    [   NumReaders-1:0]                    issue_grant;
  client_t                                        issue_client;
  logic                                           issue_enable;
  logic                                           issue;
  logic                                           ar_valid_q;
  logic    [BeatAddrWidth-1:0]                    ar_beat_addr_q;
  logic    [              7:0]                    ar_len_q;

  // burst records
  client_t                                        record_client_q[MaxReads];
  logic    [  DmaTagWidth-1:0]                    record_tag_q   [MaxReads];
  stride_t                                        record_stride_q[MaxReads];
  logic    [     MaxReads-1:0]                    record_last_q;
  slot_t                                          write_slot_q;
  slot_t                                          read_slot_q;
  count_t                                         count_q;
  slot_t   [   NumReaders-1:0]                    newest_slot_q;
  count_t  [   NumReaders-1:0]                    closed_q;
  logic                                           record_valid;

  // beat routing
  client_t                                        head_client;
  logic                                           head_last;
  stride_t                                        head_stride;
  logic                                           head_open;
  logic                                           head_newest;
  logic                                           beat;
  logic                                           pop;
  logic                                           cancel_pending;
  logic                                           cancel;
  logic                                           mark_last;
  logic                                           final_beat;
  logic    [   NumReaders-1:0]                    hold;

  // lane packing
  lane_t   [   NumReaders-1:0]                    phase_q;
  lane_t   [   NumReaders-1:0]                    fill_q;
  held_t   [   NumReaders-1:0]                    held_q;
  logic    [   NumReaders-1:0]                    error_q;
  lane_t                                          head_phase;
  lane_t                                          head_fill;
  logic    [    FillWidth-1:0]                    head_count;
  logic    [    FillWidth-1:0]                    head_end;
  lane_t                                          next_phase;
  beat_t                                          r_lanes;
  beat_t                                          packed_beat;
  logic                                           complete;
  logic                                           emit;

  // client output register
  logic                                           out_valid_q;
  client_t                                        out_client_q;
  beat_t                                          out_data_q;
  logic                                           out_error_q;
  logic                                           out_last_q;
  logic    [  DmaTagWidth-1:0]                    out_tag_q;
  logic                                           out_free;

  // ready outputs stay low until the first edge after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
    end
  end

  // client requests
  assign req_ready_o = running_q ? ~busy_q : '0;
  assign load = req_valid_i & req_ready_o;

  for (genvar c = 0; c < NumReaders; c++) begin : g_context
    ppl_dma_split u_split (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .load_i     (load[c]),
        .base_i     (req_i[c].addr[AddrWidth-1:BeatShift]),
        .beats_i    (req_i[c].beats),
        .stride_i   (req_i[c].stride),
        .advance_i  (issue && issue_grant[c]),
        .beat_addr_o(split_addr[c]),
        .len_o      (split_len[c]),
        .last_o     (split_last[c]),
        .wide_o     (split_stride[c].wide),
        .step_o     (split_stride[c].step)
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        busy_q[c] <= 1'b0;
      end else if (load[c]) begin
        busy_q[c] <= 1'b1;
      end else if (issue && issue_grant[c] && split_last[c]) begin
        busy_q[c] <= 1'b0;
      end else if (cancel && (head_client == client_t'(c))) begin
        busy_q[c] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_q[c] <= '0;
      end else if (load[c]) begin
        tag_q[c] <= req_i[c].tag;
      end
    end
  end

  // burst issue
  // The last R beat of a burst frees its record slot in its own cycle, so the AR register can
  // present the next burst one cycle after that beat even with every slot taken.
  assign issue_request = busy_q & ~hold;
  assign issue_enable  = ((count_q != FullCount) || pop) && (!ar_valid_q || ar_ready_i);
  assign issue         = issue_enable && (issue_request != '0);

  ppl_dma_arbiter #(
      .NumInputs(NumReaders)
  ) u_arbiter (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .request_i(issue_request),
      .enable_i (issue_enable),
      .grant_o  (issue_grant),
      .index_o  (issue_client)
  );

  // address channel
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
    end else if (issue) begin
      ar_valid_q <= 1'b1;
    end else if (ar_ready_i) begin
      ar_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_beat_addr_q <= '0;
      ar_len_q       <= '0;
    end else if (issue) begin
      ar_beat_addr_q <= split_addr[issue_client];
      ar_len_q       <= split_len[issue_client];
    end
  end

  always_comb begin
    ar_o       = '0;
    ar_o.id    = IdWidth'(Cfg.read_id);
    ar_o.addr  = {ar_beat_addr_q, BeatShift'(0)};
    ar_o.len   = ar_len_q;
    ar_o.size  = BeatSize;
    ar_o.burst = BurstIncr;
    ar_o.cache = CacheBufferable;
  end

  assign ar_valid_o = ar_valid_q;

  // record queue
  assign record_valid = (count_q != '0);
  assign head_client  = record_client_q[read_slot_q];
  assign head_last    = record_last_q[read_slot_q];
  assign head_stride  = record_stride_q[read_slot_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_slot_q <= '0;
      read_slot_q  <= '0;
      count_q      <= '0;
    end else begin
      if (issue) begin
        write_slot_q <= (write_slot_q == LastSlot) ? '0 : write_slot_q + 1'b1;
      end
      if (pop) begin
        read_slot_q <= (read_slot_q == LastSlot) ? '0 : read_slot_q + 1'b1;
      end
      if (issue && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !issue) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int slot = 0; slot < MaxReads; slot++) begin
        record_client_q[slot] <= '0;
        record_tag_q[slot]    <= '0;
        record_stride_q[slot] <= '0;
      end
    end else if (issue) begin
      record_client_q[write_slot_q] <= issue_client;
      record_tag_q[write_slot_q]    <= tag_q[issue_client];
      record_stride_q[write_slot_q] <= split_stride[issue_client];
    end
  end

  // A cancelled transfer ends on its newest issued burst, which may already sit behind the
  // head. Its record is flagged last here, and the issue of that client is held while the
  // error beat waits so that no newer burst can slip in.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_last_q <= '0;
    end else begin
      if (issue) begin
        record_last_q[write_slot_q] <= split_last[issue_client];
      end
      if (mark_last) begin
        record_last_q[newest_slot_q[head_client]] <= 1'b1;
      end
    end
  end

  // open and closed transfers per client
  for (genvar c = 0; c < NumReaders; c++) begin : g_tracking
    logic closing;
    logic closed;

    assign closing = (issue && issue_grant[c] && split_last[c])
        || (mark_last && (head_client == client_t'(c)));
    assign closed = pop && head_last && (head_client == client_t'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        newest_slot_q[c] <= '0;
        closed_q[c]      <= '0;
      end else begin
        if (issue && issue_grant[c]) begin
          newest_slot_q[c] <= write_slot_q;
        end
        if (closing && !closed) begin
          closed_q[c] <= closed_q[c] + 1'b1;
        end else if (closed && !closing) begin
          closed_q[c] <= closed_q[c] - 1'b1;
        end
      end
    end
  end

  // beat routing and cancellation
  assign head_open = busy_q[head_client] && (closed_q[head_client] == '0);
  assign head_newest = (newest_slot_q[head_client] == read_slot_q);
  assign cancel_pending = r_valid_i && record_valid && r_i.resp[1] && head_open;

  assign out_free = !out_valid_q || data_ready_i[out_client_q];
  assign r_ready_o = record_valid && out_free;
  assign beat = r_valid_i && r_ready_o;
  assign pop = beat && r_i.last;
  assign cancel = cancel_pending && beat;
  assign mark_last = cancel && !(head_newest && r_i.last);
  assign final_beat = r_i.last && (head_last || (cancel_pending && head_newest));

  always_comb begin
    hold = '0;
    hold[head_client] = cancel_pending;
  end

  // samples of the head beat
  // Sample k of a bus beat sits in lane phase + k * stride, and one sample fills a wide beat.
  // Every select below depends on registers only, so R data passes one lane mux.
  assign head_phase = phase_q[head_client];
  assign head_fill  = fill_q[head_client];
  assign r_lanes    = r_i.data;

  always_comb begin
    head_count = FillWidth'(BeatSamples) - FillWidth'(head_phase);
    if (head_stride.wide) begin
      head_count = FillWidth'(1);
    end else if (head_stride.step == lane_t'(2)) begin
      head_count = (head_phase < lane_t'(2)) ? FillWidth'(2) : FillWidth'(1);
    end else if (head_stride.step == lane_t'(3)) begin
      head_count = (head_phase == '0) ? FillWidth'(2) : FillWidth'(1);
    end
  end

  assign next_phase = head_phase + lane_t'(head_count[LaneIndexWidth-1:0] * head_stride.step);
  assign head_end = FillWidth'(head_fill) + head_count;
  assign complete = (head_end == FullBeat);
  assign emit = complete || final_beat;

  always_comb begin
    for (int position = 0; position < BeatSamples; position++) begin
      lane_t offset;
      lane_t lane;
      offset = lane_t'(position) - head_fill;
      lane = head_phase + lane_t'(offset * head_stride.step);
      packed_beat[position] = r_lanes[lane];
    end
    for (int position = 0; position < BeatSamples - 1; position++) begin
      if (lane_t'(position) < head_fill) begin
        packed_beat[position] = held_q[head_client][position];
      end
    end
  end

  // packing state per client
  for (genvar c = 0; c < NumReaders; c++) begin : g_packing
    logic take;

    assign take = beat && (head_client == client_t'(c));

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        phase_q[c] <= '0;
        fill_q[c]  <= '0;
        error_q[c] <= 1'b0;
      end else if (take) begin
        phase_q[c] <= final_beat ? '0 : next_phase;
        fill_q[c]  <= emit ? '0 : head_end[LaneIndexWidth-1:0];
        error_q[c] <= !emit && (error_q[c] || r_i.resp[1]);
      end
    end

    always_ff @(posedge clk_i) begin
      if (take && !emit) begin
        held_q[c] <= packed_beat[BeatSamples-2:0];
      end
    end
  end

  // client output
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q  <= 1'b0;
      out_client_q <= '0;
    end else if (beat && emit) begin
      out_valid_q  <= 1'b1;
      out_client_q <= head_client;
    end else if (out_free) begin
      out_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_error_q <= 1'b0;
      out_last_q  <= 1'b0;
      out_tag_q   <= '0;
    end else if (beat && emit) begin
      out_error_q <= error_q[head_client] || r_i.resp[1];
      out_last_q  <= final_beat;
      out_tag_q   <= record_tag_q[read_slot_q];
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat && emit) begin
      out_data_q <= packed_beat;
    end
  end

  always_comb begin
    data_valid_o = '0;
    data_valid_o[out_client_q] = out_valid_q;
  end

  assign data_o.data = out_data_q;
  assign data_o.error = out_error_q;
  assign data_o.last = out_last_q;
  assign data_o.tag = out_tag_q;
  assign idle_o = (busy_q == '0) && !record_valid && !out_valid_q;

`ifndef SYNTHESIS
  localparam int unsigned PageBytes = 256;
  localparam int unsigned PageShift = $clog2(PageBytes);
  localparam int unsigned PageBeats = PageBytes >> BeatShift;

  for (genvar c = 0; c < NumReaders; c++) begin : g_client_checks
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
        data_valid_o[c] && !data_ready_i[c] |=> data_valid_o[c] && $stable(
        data_o
    ));

    a_closed_in_queue :
    assert property (@(posedge clk_i) disable iff (!rst_ni) closed_q[c] <= count_q);

    a_no_issue_while_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni) hold[c] |-> !issue_grant[c] || !issue);

    a_packing_empty_when_idle :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !record_valid |-> fill_q[c] == '0 && phase_q[c] == '0 && !error_q[c]);
  end

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(
      ar_o
  ));

  a_ar_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ar_valid_o |-> int'(ar_o.addr[PageShift-1:BeatShift]) + int'(ar_o.len) < PageBeats);

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i && !r_ready_o |=> r_valid_i && $stable(
      r_i
  ));

  a_r_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_i |-> record_valid);

  a_r_id :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_i |-> r_i.id == IdWidth'(Cfg.read_id));

  a_records_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);

  a_record_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> count_q != FullCount || pop);

  a_record_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q != '0);

  a_ar_has_record :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_valid_o |-> record_valid);

  a_data_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(data_valid_o));

  // a bus beat never carries samples of two client beats
  a_packing_in_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat |-> head_end <= FullBeat);

  a_wide_beat_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat && head_stride.wide |-> head_count == FillWidth'(1));
`endif

endmodule
