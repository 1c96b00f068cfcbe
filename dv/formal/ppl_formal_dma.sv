module ppl_formal_dma
  import ppl_pkg::*;
#(
    parameter int unsigned NumReaders = 2,
    parameter int unsigned NumWriters = 2,
    parameter int unsigned MaxBursts = DefaultCfg.max_reads,
    // a proof drives one side at a time and keeps the other side's clients idle
    parameter bit ReadSide = 1,
    parameter bit WriteSide = 1,
    /* verilator lint_off UNUSEDPARAM */
    // property groups, the proofs take one or two at a time
    parameter bit Handshakes = 1,
    parameter bit Bursts = 1,
    parameter bit Strobes = 1,
    parameter bit Addresses = 1,
    // range of strides the clients request, 0 for no upper bound
    parameter int unsigned MinStride = 1,
    parameter int unsigned MaxStride = 0,
    // request addresses below 2^AddressBits, 0 for any
    parameter int unsigned AddressBits = 0,
    // longest request in client beats, 0 for any
    parameter int unsigned MaxBeats = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk_i,
    input logic rst_ni,

    // memory side
    input logic   ar_ready_i,
    input logic   r_valid_i,
    input axi_r_t r_i,
    input logic   aw_ready_i,
    input logic   w_ready_i,
    input logic   b_valid_i,
    input axi_b_t b_i,

    // clients
    input logic           [NumReaders-1:0] rd_req_valid_i,
    input ppl_dma_req_t   [NumReaders-1:0] rd_req_i,
    input logic           [NumReaders-1:0] rd_data_ready_i,
    input logic           [NumWriters-1:0] wr_req_valid_i,
    input ppl_dma_req_t   [NumWriters-1:0] wr_req_i,
    input logic           [NumWriters-1:0] wr_data_valid_i,
    input ppl_dma_wdata_t [NumWriters-1:0] wr_data_i,

    // what a simulation driver needs to keep the rules
    output axi_req_t                  axi_req_o,
    output logic     [NumReaders-1:0] rd_req_ready_o,
    output logic     [NumWriters-1:0] wr_req_ready_o,
    output logic     [NumWriters-1:0] wr_data_ready_o,
    output logic                      read_owed_o,
    output logic                      read_last_due_o,
    output logic                      write_response_owed_o
);

  localparam ppl_cfg_t Cfg = '{
      addr_width: DefaultCfg.addr_width,
      data_width: DefaultCfg.data_width,
      id_width: DefaultCfg.id_width,
      lite_addr_width: DefaultCfg.lite_addr_width,
      read_id: DefaultCfg.read_id,
      write_id: DefaultCfg.write_id,
      max_reads: MaxBursts,
      max_writes: MaxBursts,
      desc_prefetch: DefaultCfg.desc_prefetch,
      load_contexts: DefaultCfg.load_contexts,
      token_depth: DefaultCfg.token_depth,
      cpl_depth: DefaultCfg.cpl_depth,
      drain_contexts: DefaultCfg.drain_contexts
  };
  localparam int unsigned MaxReads = Cfg.max_reads;
  localparam int unsigned MaxWrites = Cfg.max_writes;
  localparam int unsigned BeatShift = $clog2(DataWidth / 8);
  localparam int unsigned LaneShift = $clog2(BeatSamples);
  localparam int unsigned BeatAddrWidth = AddrWidth - BeatShift;
  localparam int unsigned WordAddrWidth = BeatAddrWidth + LaneShift;
  localparam int unsigned SamplesWidth = DmaBeatsWidth + LaneShift;
  localparam int unsigned LaneBytes = StrobeWidth / BeatSamples;
  localparam int unsigned PageBytes = 256;
  localparam int unsigned PageBeats = PageBytes >> BeatShift;
  // a read past the bound already fails reads_bounded, so the queue needs no spare slot
  localparam int unsigned ReadSlots = MaxReads;
  localparam int unsigned ReadSlotWidth = $clog2(ReadSlots);
  // presented AWs still owed W beats, at most the burst queue and the W register
  localparam int unsigned BurstSlots = 2 * MaxBursts;
  localparam int unsigned BurstSlotWidth = $clog2(BurstSlots);
  localparam int unsigned TransferSlots = 2;
  localparam int unsigned CountWidth = 8;
  localparam logic [3:0] CacheBufferable = 4'b0011;

  typedef struct packed {
    logic [WordAddrWidth-1:0] base;
    logic [StrideWidth-1:0]   stride;
    logic [SamplesWidth-1:0]  samples;
  } transfer_t;

  // design under test
  axi_rsp_t                        axi_rsp;
  axi_req_t                        axi_req;
  logic           [NumReaders-1:0] rd_req_ready;
  logic           [NumWriters-1:0] wr_req_ready;
  logic           [NumWriters-1:0] wr_data_ready;
  // the client returns are checked by the unit's own assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [NumReaders-1:0] rd_data_valid;
  ppl_dma_rdata_t                  rd_data;
  logic           [NumWriters-1:0] wr_done_valid;
  ppl_dma_done_t                   wr_done;
  logic                            idle;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    axi_rsp          = '0;
    axi_rsp.ar_ready = ar_ready_i;
    axi_rsp.r_valid  = r_valid_i;
    axi_rsp.r        = r_i;
    axi_rsp.aw_ready = aw_ready_i;
    axi_rsp.w_ready  = w_ready_i;
    axi_rsp.b_valid  = b_valid_i;
    axi_rsp.b        = b_i;
  end

  ppl_dma #(
      .Cfg       (Cfg),
      .NumReaders(NumReaders),
      .NumWriters(NumWriters)
  ) u_dma (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .axi_req_o      (axi_req),
      .axi_rsp_i      (axi_rsp),
      .rd_req_valid_i (rd_req_valid_i),
      .rd_req_ready_o (rd_req_ready),
      .rd_req_i       (rd_req_i),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready_i),
      .rd_data_o      (rd_data),
      .wr_req_valid_i (wr_req_valid_i),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req_i),
      .wr_data_valid_i(wr_data_valid_i),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data_i),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o      (wr_done),
      .idle_o         (idle)
  );

  assign axi_req_o       = axi_req;
  assign rd_req_ready_o  = rd_req_ready;
  assign wr_req_ready_o  = wr_req_ready;
  assign wr_data_ready_o = wr_data_ready;

  // handshakes
  logic ar_beat;
  logic r_beat;
  logic aw_beat;
  logic w_beat;
  logic b_beat;

  assign ar_beat = axi_req.ar_valid && ar_ready_i;
  assign r_beat  = r_valid_i && axi_req.r_ready;
  assign aw_beat = axi_req.aw_valid && aw_ready_i;
  assign w_beat  = axi_req.w_valid && w_ready_i;
  assign b_beat  = b_valid_i && axi_req.b_ready;

  // last cycle's channel and client state, for the hold rules
  logic                            ar_pending_q;
  axi_ax_t                         ar_q;
  logic                            aw_pending_q;
  axi_ax_t                         aw_q;
  logic                            w_pending_q;
  axi_w_t                          w_q;
  logic                            r_pending_q;
  axi_r_t                          r_q;
  logic                            b_pending_q;
  axi_b_t                          b_q;
  logic           [NumReaders-1:0] rd_req_pending_q;
  ppl_dma_req_t   [NumReaders-1:0] rd_req_q;
  logic           [NumWriters-1:0] wr_req_pending_q;
  ppl_dma_req_t   [NumWriters-1:0] wr_req_q;
  logic           [NumWriters-1:0] wr_data_pending_q;
  ppl_dma_wdata_t [NumWriters-1:0] wr_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_pending_q      <= 1'b0;
      aw_pending_q      <= 1'b0;
      w_pending_q       <= 1'b0;
      r_pending_q       <= 1'b0;
      b_pending_q       <= 1'b0;
      rd_req_pending_q  <= '0;
      wr_req_pending_q  <= '0;
      wr_data_pending_q <= '0;
    end else begin
      ar_pending_q      <= axi_req.ar_valid && !ar_ready_i;
      aw_pending_q      <= axi_req.aw_valid && !aw_ready_i;
      w_pending_q       <= axi_req.w_valid && !w_ready_i;
      r_pending_q       <= r_valid_i && !axi_req.r_ready;
      b_pending_q       <= b_valid_i && !axi_req.b_ready;
      rd_req_pending_q  <= rd_req_valid_i & ~rd_req_ready;
      wr_req_pending_q  <= wr_req_valid_i & ~wr_req_ready;
      wr_data_pending_q <= wr_data_valid_i & ~wr_data_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    ar_q      <= axi_req.ar;
    aw_q      <= axi_req.aw;
    w_q       <= axi_req.w;
    r_q       <= r_i;
    b_q       <= b_i;
    rd_req_q  <= rd_req_i;
    wr_req_q  <= wr_req_i;
    wr_data_q <= wr_data_i;
  end

  // outstanding reads, in AR order
  logic [              7:0] read_len_q    [ReadSlots];
  logic [ReadSlotWidth-1:0] read_head_q;
  logic [ReadSlotWidth-1:0] read_tail_q;
  logic [   CountWidth-1:0] reads_q;
  logic [              7:0] read_beat_q;
  logic                     read_last_due;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_head_q <= '0;
      read_tail_q <= '0;
      reads_q     <= '0;
      read_beat_q <= '0;
    end else begin
      if (ar_beat) begin
        read_tail_q <= read_tail_q + 1'b1;
      end
      if (r_beat && r_i.last) begin
        read_head_q <= read_head_q + 1'b1;
      end
      reads_q <= reads_q + CountWidth'(ar_beat) - CountWidth'(r_beat && r_i.last);
      if (r_beat) begin
        read_beat_q <= r_i.last ? '0 : read_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_beat) begin
      read_len_q[read_tail_q] <= axi_req.ar.len;
    end
  end

  assign read_last_due = read_beat_q == read_len_q[read_head_q];

  // presented AWs and their W beats
  logic [               7:0] burst_len_q  [BurstSlots];
  logic [BurstSlotWidth-1:0] burst_head_q;
  logic [BurstSlotWidth-1:0] burst_tail_q;
  logic [  BurstSlotWidth:0] bursts_q;
  logic [               7:0] write_beat_q;
  logic                      aw_presented;
  logic [               7:0] burst_len;

  assign aw_presented = axi_req.aw_valid && !aw_pending_q;
  assign burst_len    = burst_len_q[burst_head_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      burst_head_q <= '0;
      burst_tail_q <= '0;
      bursts_q     <= '0;
      write_beat_q <= '0;
    end else begin
      if (aw_presented) begin
        burst_tail_q <= burst_tail_q + 1'b1;
      end
      if (w_beat && axi_req.w.last) begin
        burst_head_q <= burst_head_q + 1'b1;
      end
      bursts_q <= bursts_q + (BurstSlotWidth + 1)'(aw_presented) -
          (BurstSlotWidth + 1)'(w_beat && axi_req.w.last);
      if (w_beat) begin
        write_beat_q <= axi_req.w.last ? '0 : write_beat_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (aw_presented) begin
      burst_len_q[burst_tail_q] <= axi_req.aw.len;
    end
  end

  // write responses owed
  logic [CountWidth-1:0] aw_count_q;
  logic [CountWidth-1:0] w_last_count_q;
  logic [CountWidth-1:0] b_count_q;
  logic [CountWidth-1:0] writes;
  logic                  write_response_owed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_count_q     <= '0;
      w_last_count_q <= '0;
      b_count_q      <= '0;
    end else begin
      aw_count_q     <= aw_count_q + CountWidth'(aw_beat);
      w_last_count_q <= w_last_count_q + CountWidth'(w_beat && axi_req.w.last);
      b_count_q      <= b_count_q + CountWidth'(b_beat);
    end
  end

  assign writes = aw_count_q - b_count_q;
  assign write_response_owed = (writes != '0) && (w_last_count_q != b_count_q);

  // write transfers in acceptance order, walked sample by sample as their W beats pass
  transfer_t                    transfer_q      [TransferSlots];
  logic                         transfer_head_q;
  logic                         transfer_tail_q;
  logic      [             1:0] transfers_q;
  logic                         walking_q;
  logic      [   LaneShift-1:0] walk_lane_q;
  logic      [SamplesWidth-1:0] walk_left_q;
  logic                         transfer_accept;
  transfer_t                    transfer_in;
  transfer_t                    transfer_head;
  logic      [   LaneShift-1:0] next_lane;
  logic      [SamplesWidth-1:0] samples_left;
  logic      [ BeatSamples-1:0] sample_lane;
  logic      [     LaneShift:0] beat_samples;
  logic      [   LaneShift-1:0] advance;
  logic                         transfer_done;

  assign transfer_accept = (wr_req_valid_i & wr_req_ready) != '0;

  always_comb begin
    transfer_in = '0;
    for (int c = 0; c < NumWriters; c++) begin
      if (wr_req_valid_i[c] && wr_req_ready[c]) begin
        transfer_in.base    = {wr_req_i[c].addr[AddrWidth-1:BeatShift], LaneShift'(0)};
        transfer_in.stride  = wr_req_i[c].stride;
        transfer_in.samples = SamplesWidth'(wr_req_i[c].beats) << LaneShift;
      end
    end
  end

  assign transfer_head = transfer_q[transfer_head_q];

  // Sample j of the beat that holds the next sample sits at lane p[1:0] + j * stride, so the
  // lanes follow from the low address bits alone. The AW checks place the beats.
  always_comb begin
    next_lane    = walking_q ? walk_lane_q : transfer_head.base[LaneShift-1:0];
    samples_left = walking_q ? walk_left_q : transfer_head.samples;
    sample_lane  = '0;
    beat_samples = '0;
    advance      = '0;
    for (int j = 0; j < BeatSamples; j++) begin
      logic [StrideWidth+LaneShift:0] position;
      position = (StrideWidth + LaneShift + 1)'(next_lane) +
          (StrideWidth + LaneShift + 1)'(j) * (StrideWidth + LaneShift + 1)'(transfer_head.stride);
      if (32'(samples_left) > j && 32'(position) < BeatSamples) begin
        sample_lane[position[LaneShift-1:0]] = 1'b1;
        beat_samples = beat_samples + 1'b1;
        advance = advance + transfer_head.stride[LaneShift-1:0];
      end
    end
  end

  assign transfer_done = w_beat && samples_left == SamplesWidth'(beat_samples);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfer_head_q <= 1'b0;
      transfer_tail_q <= 1'b0;
      transfers_q     <= '0;
      walking_q       <= 1'b0;
      walk_lane_q     <= '0;
      walk_left_q     <= '0;
    end else begin
      if (transfer_accept) begin
        transfer_tail_q <= !transfer_tail_q;
      end
      if (transfer_done) begin
        transfer_head_q <= !transfer_head_q;
      end
      transfers_q <= transfers_q + 2'(transfer_accept) - 2'(transfer_done);
      if (w_beat) begin
        walking_q   <= !transfer_done;
        walk_lane_q <= next_lane + advance;
        walk_left_q <= samples_left - SamplesWidth'(beat_samples);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer_accept) begin
      transfer_q[transfer_tail_q] <= transfer_in;
    end
  end

  // AW bursts of the transfer being issued
  logic                     aw_open_q;
  logic                     aw_narrow_q;
  logic [BeatAddrWidth-1:0] aw_next_beat_q;
  logic [BeatAddrWidth-1:0] aw_last_beat_q;
  logic [WordAddrWidth-1:0] aw_sample_q;
  logic [ SamplesWidth-1:0] aw_samples_q;
  logic [  StrideWidth-1:0] aw_stride_q;
  logic [BeatAddrWidth-1:0] aw_start;
  logic [  BeatAddrWidth:0] aw_end;
  logic [WordAddrWidth-1:0] last_sample;
  logic                     aw_expected;

  assign aw_start = axi_req.aw.addr[AddrWidth-1:BeatShift];
  assign aw_end = (BeatAddrWidth + 1)'(aw_start) + (BeatAddrWidth + 1)'(axi_req.aw.len);
  assign last_sample = transfer_in.base +
      WordAddrWidth'(transfer_in.samples - 1'b1) * WordAddrWidth'(transfer_in.stride);

  always_comb begin
    if (aw_narrow_q) begin
      aw_expected = aw_start == aw_next_beat_q && aw_end <= (BeatAddrWidth + 1)'(aw_last_beat_q);
    end else begin
      aw_expected = aw_start == aw_sample_q[WordAddrWidth-1:LaneShift] && axi_req.aw.len == '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_open_q <= 1'b0;
    end else if (transfer_accept) begin
      aw_open_q <= 1'b1;
    end else if (aw_presented) begin
      aw_open_q <= aw_narrow_q ? aw_end != (BeatAddrWidth + 1)'(aw_last_beat_q) :
          aw_samples_q != SamplesWidth'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer_accept) begin
      aw_narrow_q    <= 32'(transfer_in.stride) <= BeatSamples;
      aw_next_beat_q <= transfer_in.base[WordAddrWidth-1:LaneShift];
      aw_last_beat_q <= last_sample[WordAddrWidth-1:LaneShift];
      aw_sample_q    <= transfer_in.base;
      aw_samples_q   <= transfer_in.samples;
      aw_stride_q    <= transfer_in.stride;
    end else if (aw_presented) begin
      aw_next_beat_q <= aw_end[BeatAddrWidth-1:0] + 1'b1;
      aw_sample_q    <= aw_sample_q + WordAddrWidth'(aw_stride_q);
      aw_samples_q   <= aw_samples_q - 1'b1;
    end
  end

  // client rules
  logic [NumReaders-1:0] rd_req_kept;
  logic [NumWriters-1:0] wr_req_kept;
  logic [NumWriters-1:0] wr_data_kept;
  logic                  clients_kept;

  always_comb begin
    for (int c = 0; c < NumReaders; c++) begin
      rd_req_kept[c] = (!rd_req_pending_q[c] || (rd_req_valid_i[c] && rd_req_i[c] == rd_req_q[c]))
          && (!rd_req_valid_i[c] || (rd_req_i[c].beats != '0 && rd_req_i[c].stride != '0 &&
          rd_req_i[c].addr[BeatShift-1:0] == '0));
    end
    for (int c = 0; c < NumWriters; c++) begin
      wr_req_kept[c] = (!wr_req_pending_q[c] || (wr_req_valid_i[c] && wr_req_i[c] == wr_req_q[c]))
          && (!wr_req_valid_i[c] || (wr_req_i[c].beats != '0 && wr_req_i[c].stride != '0 &&
          wr_req_i[c].addr[BeatShift-1:0] == '0));
      // both write clients strobe every byte of their samples
      wr_data_kept[c] = (!wr_data_pending_q[c] ||
          (wr_data_valid_i[c] && wr_data_i[c] == wr_data_q[c])) &&
          (!wr_data_valid_i[c] || wr_data_i[c].strb == '1);
    end
  end

  assign clients_kept = rd_req_kept == '1 && wr_req_kept == '1 && wr_data_kept == '1 &&
      (ReadSide || rd_req_valid_i == '0) && (WriteSide || wr_req_valid_i == '0);

  // memory rules
  logic memory_kept;

  assign memory_kept = (!r_pending_q || (r_valid_i && r_i == r_q)) &&
      (!r_valid_i || (reads_q != '0 && r_i.last == read_last_due && r_i.id == '0)) &&
      (!b_pending_q || (b_valid_i && b_i == b_q)) &&
      (!b_valid_i || (write_response_owed && b_i.id == '0));

  // master rules
  logic ar_legal;
  logic aw_legal;
  logic w_after_aw;
  logic w_last_matches;
  logic w_strobes_match;
  logic aw_address_matches;
  logic transfers_covered;
  logic transfers_in_turn;
  logic w_in_transfer;

  function automatic logic burst_legal(axi_ax_t ax, logic [IdWidth-1:0] id);
    return ax.id == id && ax.size == BeatSize && ax.burst == BurstIncr && !ax.lock &&
        ax.cache == CacheBufferable && ax.prot == '0 && ax.qos == '0 &&
        ax.addr[BeatShift-1:0] == '0 && ax.len < 8'(MaxBurstBeats) &&
        32'(ax.addr[$clog2(PageBytes)-1:BeatShift]) + 32'(ax.len) < PageBeats;
  endfunction

  assign ar_legal = !axi_req.ar_valid || burst_legal(axi_req.ar, IdWidth'(Cfg.read_id));
  assign aw_legal = !axi_req.aw_valid || burst_legal(axi_req.aw, IdWidth'(Cfg.write_id));
  assign w_after_aw = !axi_req.w_valid || bursts_q != '0;
  assign w_last_matches = !axi_req.w_valid || axi_req.w.last == (write_beat_q == burst_len);

  always_comb begin
    w_strobes_match = axi_req.w.strb != '0;
    for (int lane = 0; lane < BeatSamples; lane++) begin
      if (axi_req.w.strb[lane*LaneBytes+:LaneBytes] != (sample_lane[lane] ? '1 : '0)) begin
        w_strobes_match = 1'b0;
      end
    end
    w_strobes_match = w_strobes_match || !axi_req.w_valid;
  end

  assign aw_address_matches = !aw_presented || (aw_open_q && aw_expected);
  assign transfers_covered = !transfer_accept || !aw_open_q;
  assign w_in_transfer = !axi_req.w_valid || transfers_q != '0;
  assign transfers_in_turn = !transfer_accept || transfers_q < 2'(TransferSlots);

  assign read_owed_o = reads_q != '0;
  assign read_last_due_o = read_last_due;
  assign write_response_owed_o = write_response_owed;

`ifdef FORMAL
  // request bounds, where the proof sets them
  logic requests_bounded;

  always_comb begin
    requests_bounded = 1'b1;
    for (int c = 0; c < NumReaders; c++) begin
      if (32'(rd_req_i[c].stride) < MinStride ||
          (MaxStride != 0 && 32'(rd_req_i[c].stride) > MaxStride)) begin
        requests_bounded = 1'b0;
      end
      if (AddressBits != 0 && (rd_req_i[c].addr >> AddressBits) != '0) begin
        requests_bounded = 1'b0;
      end
      if (MaxBeats != 0 && 32'(rd_req_i[c].beats) > MaxBeats) begin
        requests_bounded = 1'b0;
      end
    end
    for (int c = 0; c < NumWriters; c++) begin
      if (32'(wr_req_i[c].stride) < MinStride ||
          (MaxStride != 0 && 32'(wr_req_i[c].stride) > MaxStride)) begin
        requests_bounded = 1'b0;
      end
      if (AddressBits != 0 && (wr_req_i[c].addr >> AddressBits) != '0) begin
        requests_bounded = 1'b0;
      end
      if (MaxBeats != 0 && 32'(wr_req_i[c].beats) > MaxBeats) begin
        requests_bounded = 1'b0;
      end
    end
  end

  logic ar_held;
  logic aw_held;
  logic w_held;
  logic reads_bounded;
  logic writes_bounded;

  assign ar_held = !ar_pending_q || (axi_req.ar_valid && axi_req.ar == ar_q);
  assign aw_held = !aw_pending_q || (axi_req.aw_valid && axi_req.aw == aw_q);
  assign w_held = !w_pending_q || (axi_req.w_valid && axi_req.w == w_q);
  assign reads_bounded = 32'(reads_q) + 32'(ar_beat) <= MaxReads;
  assign writes_bounded = 32'(writes) + 32'(aw_beat) <= MaxWrites;

  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
    if (rst_ni) begin
      assume (clients_kept);
      assume (requests_bounded);
      assume (memory_kept);
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (ReadSide && Handshakes) begin
        assert (ar_held);
        assert (ar_legal);
        assert (reads_bounded);
      end
      if (WriteSide && Handshakes) begin
        assert (aw_held);
        assert (w_held);
        assert (aw_legal);
        assert (writes_bounded);
      end
      if (WriteSide && Bursts) begin
        assert (w_after_aw);
        assert (w_last_matches);
      end
      if (WriteSide && Strobes) begin
        assert (transfers_in_turn);
        assert (w_in_transfer);
        assert (w_strobes_match);
      end
      if (WriteSide && Addresses) begin
        assert (aw_address_matches);
        assert (transfers_covered);
      end
    end
  end
`else
  int failures = 0;

  a_clients_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clients_kept)
  else failures++;

  a_memory_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) memory_kept)
  else failures++;

  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req.ar_valid && !ar_ready_i |=> axi_req.ar_valid && $stable(
      axi_req.ar
  ))
  else failures++;

  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req.aw_valid && !aw_ready_i |=> axi_req.aw_valid && $stable(
      axi_req.aw
  ))
  else failures++;

  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req.w_valid && !w_ready_i |=> axi_req.w_valid && $stable(
      axi_req.w
  ))
  else failures++;

  a_reads_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ar_beat |-> 32'(reads_q) < MaxReads)
  else failures++;

  a_writes_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_beat |-> 32'(writes) < MaxWrites)
  else failures++;

  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req.ar_valid |-> burst_legal(
      axi_req.ar, IdWidth'(Cfg.read_id)
  ))
  else failures++;

  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req.aw_valid |-> burst_legal(
      axi_req.aw, IdWidth'(Cfg.write_id)
  ))
  else failures++;

  a_w_after_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_after_aw)
  else failures++;

  a_w_in_transfer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_in_transfer)
  else failures++;

  a_w_last_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      axi_req.w_valid |-> axi_req.w.last == (write_beat_q == burst_len))
  else failures++;

  a_w_strobes_match :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_req.w_valid |-> w_strobes_match)
  else failures++;

  a_aw_address_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_address_matches)
  else failures++;

  a_transfers_covered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) transfers_covered)
  else failures++;

  a_transfers_in_turn :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      transfer_accept |-> transfers_q < 2'(TransferSlots))
  else failures++;
`endif

endmodule
