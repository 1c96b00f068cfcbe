module ppl_drain_window
  import ppl_pkg::*;
#(
    parameter int unsigned Slots = 64,
    parameter int unsigned ContextWidth = 3
) (
    input  logic                                     clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                     rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                     insert_valid_i,
    output logic                                     insert_ready_o,
    input  logic [ BeatSamples-1:0][  BankWidth-1:0] insert_bank_i,
    input  logic [ BeatSamples-1:0][OffsetWidth-1:0] insert_offset_i,
    input  logic [ContextWidth-1:0]                  insert_context_i,
    input  logic                                     insert_last_i,

    // job being read and its buffer
    output logic       [ContextWidth-1:0] read_context_o,
    input  logic       [ BufferWidth-1:0] read_buffer_i,
    output ppl_port_t                     read_o,
    // the valid bits of the read data are checked by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_rdata_t                    rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // every read of a job has returned
    output logic                   done_valid_o,
    output logic [BufferWidth-1:0] done_buffer_o,

    output logic                         beat_valid_o,
    input  logic                         beat_ready_i,
    output ppl_word_t [ BeatSamples-1:0] beat_words_o,
    output logic      [ContextWidth-1:0] beat_context_o,
    output logic                         beat_last_o
);

  localparam int unsigned BeatSlots = Slots / BeatSamples;
  localparam int unsigned SlotWidth = $clog2(Slots);
  localparam int unsigned BeatSlotWidth = $clog2(BeatSlots);
  localparam int unsigned LaneShift = $clog2(BeatSamples);

  typedef logic [SlotWidth-1:0] slot_t;

  // window bookkeeping, beats enter at the tail and leave at the head in output order
  logic [BeatSlotWidth-1:0] head_q;
  logic [BeatSlotWidth-1:0] tail_q;
  logic [BeatSlotWidth:0] used_q;
  logic [Slots-1:0] pending_q;
  logic [Slots-1:0] arrived_q;
  logic [BankWidth-1:0] bank_q[Slots];
  logic [OffsetWidth-1:0] offset_q[Slots];
  ppl_word_t data_q[Slots];
  logic [ContextWidth-1:0] row_context_q[BeatSlots];
  logic [BeatSlots-1:0] row_last_q;

  logic insert;
  logic hand_off;
  logic [Slots-1:0] insert_slots;
  logic [Slots-1:0] head_slots;
  logic [NumBanks-1:0] grant_valid;

  assign insert_ready_o = (used_q != (BeatSlotWidth + 1)'(BeatSlots));
  assign insert = insert_valid_i && insert_ready_o;
  assign hand_off = beat_valid_o && beat_ready_i;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      insert_slots[slot] = insert && (slot_t'(slot) >> LaneShift == slot_t'(tail_q));
      head_slots[slot]   = (slot_t'(slot) >> LaneShift == slot_t'(head_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q <= '0;
      tail_q <= '0;
      used_q <= '0;
    end else begin
      if (insert) begin
        tail_q <= tail_q + 1'b1;
      end
      if (hand_off) begin
        head_q <= head_q + 1'b1;
      end
      if (insert && !hand_off) begin
        used_q <= used_q + 1'b1;
      end else if (hand_off && !insert) begin
        used_q <= used_q - 1'b1;
      end
    end
  end

  // Bank and context of a slot steer the returns and the hand-off even while the slot is
  // empty, so they are reset to keep unknown state out of the control paths.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        bank_q[slot]   <= '0;
        offset_q[slot] <= '0;
      end
      for (int unsigned row = 0; row < BeatSlots; row++) begin
        row_context_q[row] <= '0;
      end
      row_last_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        if (insert_slots[slot]) begin
          bank_q[slot]   <= insert_bank_i[slot%BeatSamples];
          offset_q[slot] <= insert_offset_i[slot%BeatSamples];
        end
      end
      if (insert) begin
        row_context_q[tail_q] <= insert_context_i;
        row_last_q[tail_q]    <= insert_last_i;
      end
    end
  end

  // Only the job being read may pick, because the pool port names one buffer a cycle. The
  // job is closed once its last beat is in the window, and finishes when it has no pending
  // position left, which costs one cycle between jobs.
  logic [ContextWidth-1:0] read_context_q;
  logic [ContextWidth:0] closed_q;
  logic [Slots-1:0] read_mask;
  logic read_pending;
  logic finish;
  logic close;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      read_mask[slot] = row_context_q[slot/BeatSamples] == read_context_q;
    end
  end

  assign read_pending = (pending_q & read_mask) != '0;
  assign finish = (closed_q != '0) && !read_pending;
  assign close = insert && insert_last_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_context_q <= '0;
      closed_q       <= '0;
    end else begin
      if (close && !finish) begin
        closed_q <= closed_q + 1'b1;
      end else if (finish && !close) begin
        closed_q <= closed_q - 1'b1;
      end
      if (finish) begin
        read_context_q <= read_context_q + 1'b1;
      end
    end
  end

  assign read_context_o = read_context_q;

  // oldest pending position of every bank
  // slots from the head beat upwards are older than the slots below it, which hold
  // positions that wrapped around the window
  logic [Slots-1:0] older_mask;
  logic [NumBanks-1:0][Slots-1:0] grant;
  slot_t [NumBanks-1:0] grant_slot;
  logic [NumBanks-1:0][OffsetWidth-1:0] grant_offset;
  logic [Slots-1:0] granted;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      older_mask[slot] = (slot_t'(slot) >> LaneShift) >= slot_t'(head_q);
    end
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_pick
    logic [Slots-1:0] request;
    logic [Slots-1:0] request_old;

    always_comb begin
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        request[slot] = pending_q[slot] && read_mask[slot] && (bank_q[slot] == BankWidth'(bank));
      end
    end

    assign request_old = request & older_mask;
    assign grant[bank] = (request_old != '0) ? (request_old & (~request_old + 1'b1)) :
        (request & (~request + 1'b1));
    assign grant_valid[bank] = (request != '0);

    always_comb begin
      grant_slot[bank]   = '0;
      grant_offset[bank] = '0;
      for (int unsigned slot = 0; slot < Slots; slot++) begin
        grant_slot[bank] |= grant[bank][slot] ? slot_t'(slot) : '0;
        grant_offset[bank] |= grant[bank][slot] ? offset_q[slot] : '0;
      end
    end
  end

  always_comb begin
    granted = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      granted |= grant[bank];
    end
  end

  // read lane b always reads bank b
  logic [NumBanks-1:0] read_valid_q;
  slot_t [NumBanks-1:0] read_slot_q;
  logic [NumBanks-1:0][OffsetWidth-1:0] read_offset_q;
  logic [BufferWidth-1:0] read_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q     <= '0;
      read_valid_q  <= '0;
      read_slot_q   <= '0;
      read_offset_q <= '0;
      read_buffer_q <= '0;
    end else begin
      pending_q    <= (pending_q & ~granted) | insert_slots;
      read_valid_q <= grant_valid;
      for (int unsigned bank = 0; bank < NumBanks; bank++) begin
        if (grant_valid[bank]) begin
          read_slot_q[bank]   <= grant_slot[bank];
          read_offset_q[bank] <= grant_offset[bank];
        end
      end
      if (grant_valid != '0) begin
        read_buffer_q <= read_buffer_i;
      end
    end
  end

  always_comb begin
    read_o = '0;
    read_o.buffer = read_buffer_q;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      read_o.lanes[bank].valid  = read_valid_q[bank];
      read_o.lanes[bank].bank   = BankWidth'(bank);
      read_o.lanes[bank].offset = read_offset_q[bank];
    end
  end

  // slot tags follow the pool latency
  logic [PoolReadLatency-1:0][NumBanks-1:0] tag_valid_q;
  slot_t [PoolReadLatency-1:0][NumBanks-1:0] tag_slot_q;
  logic [NumBanks-1:0] return_valid;
  slot_t [NumBanks-1:0] return_slot;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_valid_q <= '0;
    end else begin
      tag_valid_q <= {tag_valid_q[PoolReadLatency-2:0], read_valid_q};
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_slot_q <= '0;
    end else begin
      tag_slot_q <= {tag_slot_q[PoolReadLatency-2:0], read_slot_q};
    end
  end

  assign return_valid = tag_valid_q[PoolReadLatency-1];
  assign return_slot  = tag_slot_q[PoolReadLatency-1];

  // reorder buffer, written by position as words return
  logic [Slots-1:0] returned;

  always_comb begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      returned[slot] = return_valid[bank_q[slot]] && (return_slot[bank_q[slot]] == slot_t'(slot));
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned slot = 0; slot < Slots; slot++) begin
      if (returned[slot]) begin
        data_q[slot] <= rdata_i.data[bank_q[slot]];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arrived_q <= '0;
    end else begin
      arrived_q <= (arrived_q & ~(hand_off ? head_slots : '0)) | returned;
    end
  end

  // a finished job's last read returns PoolReadLatency cycles after it was issued
  logic [PoolReadLatency-1:0] done_valid_q;
  logic [PoolReadLatency-1:0][BufferWidth-1:0] done_buffer_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q  <= '0;
      done_buffer_q <= '0;
    end else begin
      done_valid_q  <= {done_valid_q[PoolReadLatency-2:0], finish};
      done_buffer_q <= {done_buffer_q[PoolReadLatency-2:0], read_buffer_q};
    end
  end

  assign done_valid_o = done_valid_q[PoolReadLatency-1];
  assign done_buffer_o = done_buffer_q[PoolReadLatency-1];

  // head beat in natural order
  assign beat_valid_o = (arrived_q & head_slots) == head_slots;
  assign beat_context_o = row_context_q[head_q];
  assign beat_last_o = row_last_q[head_q];

  for (genvar lane = 0; lane < BeatSamples; lane++) begin : g_beat
    assign beat_words_o[lane] = data_q[{head_q, LaneShift'(lane)}];
  end

`ifndef SYNTHESIS
  if (Slots % BeatSamples != 0 || (1 << BeatSlotWidth) != BeatSlots) begin : g_bad_slots
    $error("ppl_drain_window needs a power-of-two number of beats");
  end

  // handshakes
  a_insert_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_valid_i && !insert_ready_o |=> insert_valid_i && $stable(
      {insert_bank_i, insert_offset_i, insert_context_i, insert_last_i}
  ));
  a_beat_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_valid_o && !beat_ready_i |=> beat_valid_o && $stable(
      {beat_words_o, beat_context_o, beat_last_o}
  ));

  // window bookkeeping
  a_read_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rdata_i.valid == return_valid);
  a_used_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      used_q <= (BeatSlotWidth + 1)'(BeatSlots));
  a_insert_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((pending_q | arrived_q) & insert_slots) == '0);
  a_return_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ((pending_q | arrived_q) & returned) == '0);
  a_beat_occupied :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_valid_o |-> used_q != '0);
  a_closed_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(closed_q) <= (1 << ContextWidth));
  a_read_one_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (granted & ~read_mask) == '0);
  a_read_buffer_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_valid != '0) && !finish && $past(
      grant_valid != '0 && !finish
  ) |-> $stable(
      read_buffer_i
  ));
  a_one_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      granted
  ) == $countones(
      grant_valid
  ));
`endif

endmodule
