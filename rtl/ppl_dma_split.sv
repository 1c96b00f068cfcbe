module ppl_dma_split
  import ppl_pkg::*;
#(
    localparam int unsigned BeatShift = $clog2(DataWidth / 8),
    localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift
) (
    input  logic [BeatAddrWidth-1:0] beat_addr_i,
    input  logic [DmaBeatsWidth-1:0] beats_i,
    output logic [              7:0] len_o,
    output logic                     last_o,
    output logic [BeatAddrWidth-1:0] next_beat_addr_o,
    output logic [DmaBeatsWidth-1:0] next_beats_o
);

  localparam int unsigned PageBytes = 256;
  localparam int unsigned PageBeatWidth = $clog2(PageBytes) - BeatShift;
  localparam int unsigned RoomWidth = PageBeatWidth + 1;
  localparam logic [RoomWidth-1:0] PageBeats = RoomWidth'(PageBytes >> BeatShift);

  logic [PageBeatWidth-1:0] page_offset;
  logic [    RoomWidth-1:0] room;
  logic [PageBeatWidth-1:0] tail_len;
  logic [PageBeatWidth-1:0] page_len;

  assign page_offset = beat_addr_i[PageBeatWidth-1:0];
  assign room = PageBeats - RoomWidth'(page_offset);
  assign last_o = (beats_i <= DmaBeatsWidth'(room));

  // a burst runs to the page end unless the transfer ends first
  assign tail_len = beats_i[PageBeatWidth-1:0] - 1'b1;
  assign page_len = ~page_offset;
  assign len_o = 8'(last_o ? tail_len : page_len);

  // next burst starts on the next page
  assign next_beat_addr_o = {beat_addr_i[BeatAddrWidth-1:PageBeatWidth] + 1'b1, PageBeatWidth'(0)};
  assign next_beats_o = beats_i - DmaBeatsWidth'(room);

`ifndef SYNTHESIS
  if (PageBytes >> BeatShift != MaxBurstBeats) begin : g_bad_page
    $error("ppl_dma_split expects one page to hold one longest burst");
  end
`endif

endmodule
