module ppl_dma_split
  import ppl_pkg::*;
#(
    localparam int unsigned BeatShift = $clog2(DataWidth / 8),
    localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift,
    localparam int unsigned LaneShift = $clog2(BeatSamples),
    localparam int unsigned WordAddrWidth = AddrWidth - BeatShift + LaneShift,
    localparam int unsigned LeftWidth = DmaBeatsWidth + LaneShift,
    localparam int unsigned LenWidth = 8
) (
    input logic clk_i,
    input logic rst_ni,

    // transfer, with a beat-aligned base
    input logic                     load_i,
    input logic [BeatAddrWidth-1:0] base_i,
    input logic [DmaBeatsWidth-1:0] beats_i,
    input logic [  StrideWidth-1:0] stride_i,
    input logic                     advance_i,

    // next burst
    output logic [BeatAddrWidth-1:0] beat_addr_o,
    output logic [     LenWidth-1:0] len_o,
    output logic                     last_o,

    // stride class for the lane steering, wide means one sample per bus beat
    output logic                 wide_o,
    output logic [LaneShift-1:0] step_o
);

  localparam int unsigned PageBytes = 256;
  localparam int unsigned PageBeatWidth = $clog2(PageBytes) - BeatShift;
  localparam int unsigned RoomWidth = PageBeatWidth + 1;
  localparam logic [RoomWidth-1:0] PageBeats = RoomWidth'(PageBytes >> BeatShift);
  localparam logic [StrideWidth-1:0] SpanStrides = StrideWidth'(BeatSamples);

  logic [WordAddrWidth-1:0] word_addr_q;
  logic [    LeftWidth-1:0] left_q;
  logic [  StrideWidth-1:0] stride_q;
  logic                     single_q;
  logic                     wide_q;
  logic [    LaneShift-1:0] step_q;
  logic [    RoomWidth-1:0] room_q;

  logic [    LeftWidth-1:0] request_beats;
  logic [    LeftWidth-1:0] request_left;
  logic                     request_single;

  logic [BeatAddrWidth-1:0] beat_addr;
  logic [PageBeatWidth-1:0] page_offset;
  logic [    RoomWidth-1:0] request_room;
  logic                     page_last;
  logic [PageBeatWidth-1:0] tail_len;
  logic [PageBeatWidth-1:0] page_len;
  logic [BeatAddrWidth-1:0] next_page;

  // bus beats of a transfer
  // Strides 1 to 4 read or write the span, which is exactly beats * stride bus beats because
  // the base is beat aligned. Larger strides cost one single-beat burst per sample.
  assign request_beats  = LeftWidth'(beats_i);
  assign request_single = (stride_i > SpanStrides);

  always_comb begin
    unique case (stride_i[LaneShift:0])
      (LaneShift + 1)'(2): request_left = request_beats << 1;
      (LaneShift + 1)'(3): request_left = request_beats + (request_beats << 1);
      default: request_left = request_beats;
    endcase
    if (request_single || (stride_i == SpanStrides)) begin
      request_left = request_beats << LaneShift;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      single_q <= 1'b0;
      wide_q   <= 1'b0;
      step_q   <= LaneShift'(1);
    end else if (load_i) begin
      single_q <= request_single;
      wide_q   <= (stride_i >= SpanStrides);
      step_q   <= (stride_i == '0) ? LaneShift'(1) : stride_i[LaneShift-1:0];
    end
  end

  // room left in the first page
  // The room is registered beside the address to keep the page split at one compare or
  // subtract. Single-beat advances leave it stale because only span bursts read it.
  assign request_room = PageBeats - RoomWidth'(base_i[PageBeatWidth-1:0]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_addr_q <= '0;
      left_q      <= '0;
      stride_q    <= '0;
      room_q      <= PageBeats;
    end else if (load_i) begin
      word_addr_q <= {base_i, LaneShift'(0)};
      left_q      <= request_left;
      stride_q    <= stride_i;
      room_q      <= request_room;
    end else if (advance_i) begin
      if (single_q) begin
        word_addr_q <= word_addr_q + WordAddrWidth'(stride_q);
        left_q      <= left_q - 1'b1;
      end else begin
        word_addr_q <= {next_page, LaneShift'(0)};
        left_q      <= left_q - LeftWidth'(room_q);
        room_q      <= PageBeats;
      end
    end
  end

  // page split of span bursts
  assign beat_addr = word_addr_q[WordAddrWidth-1:LaneShift];
  assign page_offset = beat_addr[PageBeatWidth-1:0];
  assign page_last = (left_q <= LeftWidth'(room_q));
  assign tail_len = left_q[PageBeatWidth-1:0] - 1'b1;
  assign page_len = ~page_offset;
  assign next_page = {beat_addr[BeatAddrWidth-1:PageBeatWidth] + 1'b1, PageBeatWidth'(0)};

  assign beat_addr_o = beat_addr;
  assign len_o = single_q ? '0 : LenWidth'(page_last ? tail_len : page_len);
  assign last_o = single_q ? (left_q == LeftWidth'(1)) : page_last;
  assign wide_o = wide_q;
  assign step_o = step_q;

`ifndef SYNTHESIS
  if (PageBytes >> BeatShift != MaxBurstBeats) begin : g_bad_page
    $error("ppl_dma_split expects one page to hold one longest burst");
  end

  a_load_not_empty :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_i |-> beats_i != '0 && stride_i != '0);

  a_advance_within_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) advance_i && !load_i |-> left_q != '0);

  a_room_agrees :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !single_q |-> room_q == PageBeats - RoomWidth'(page_offset));

  a_span_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !single_q |-> word_addr_q[LaneShift-1:0] == '0);

  a_span_in_page :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !single_q && left_q != '0 |-> int'(page_offset) + int'(len_o) < int'(PageBeats));

  a_single_len :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_q |-> len_o == '0);
`endif

endmodule
