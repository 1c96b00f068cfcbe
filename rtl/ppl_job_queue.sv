module ppl_job_queue
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the completion ring fields of the configuration are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ppl_regs_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [RingIndexWidth-1:0] dring_cons_o,
    output logic busy_o,

    // descriptor reads
    output logic           rd_req_valid_o,
    input  logic           rd_req_ready_i,
    output ppl_dma_req_t   rd_req_o,
    input  logic           rd_data_valid_i,
    output logic           rd_data_ready_o,
    // the tag is checked by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_dma_rdata_t rd_data_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // decoded jobs
    output logic     job_valid_o,
    input  logic     job_ready_i,
    output ppl_job_t job_o
);

  localparam int unsigned MaxFetch = 8;
  localparam int unsigned MaxOutstanding = 2;
  localparam int unsigned Depth = Cfg.desc_prefetch;
  localparam int unsigned CreditWidth = $clog2(Depth + 1);
  localparam int unsigned FetchWidth = $clog2(MaxFetch + 1);
  localparam int unsigned SlotWidth = MaxLog2N + 1;
  localparam int unsigned DescBytesLog2 = 5;
  localparam int unsigned SettleCycles = 2;
  localparam int unsigned SettleWidth = $clog2(SettleCycles + 1);
  localparam int unsigned HalfFetch = (Depth < MaxFetch ? Depth : MaxFetch) / 2;

  typedef logic [RingIndexWidth-1:0] index_t;
  typedef logic [FetchWidth-1:0] fetch_count_t;
  typedef logic [CreditWidth-1:0] credit_t;
  typedef logic [SettleWidth-1:0] settle_t;
  typedef logic [SlotWidth-1:0] slot_count_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [SeqWidth-1:0] seq_t;

  // fetches in issue order, entry 0 is the one receiving data
  typedef struct packed {
    logic valid;
    logic discard;
    fetch_count_t count;
  } fetch_t;

  fetch_t       [MaxOutstanding-1:0] fetch_list_q;
  index_t                            fetch_q;
  index_t                            cons_q;
  seq_t                              seq_q;
  credit_t                           credit_q;
  settle_t                           settle_q;
  logic                              data_ready_q;
  logic                              rd_req_valid_q;
  ppl_dma_req_t                      rd_req_q;

  // fetch decision, two registered steps
  index_t                            ring_mask;
  index_t                            slot;
  slot_count_t                       ring_size;
  index_t                            avail_q;
  slot_count_t                       to_end_q;
  addr_t                             addr_q;
  fetch_count_t                      count_q;
  fetch_count_t                      count_less_q;
  fetch_count_t                      target_q;
  addr_t                             fetch_addr_q;
  fetch_count_t                      avail_clamped;
  fetch_count_t                      to_end_clamped;
  fetch_count_t                      credit_clamped;
  fetch_count_t                      avail_less;
  fetch_count_t                      to_end_less;
  fetch_count_t                      credit_less;
  logic                              end_below_avail;
  logic                              credit_below_avail;
  logic                              credit_below_end;
  logic                              credit_below_target;
  fetch_count_t                      count_next;
  fetch_count_t                      count_less_next;
  fetch_count_t                      target_next;
  logic                              check_busy;
  logic                              list_room;
  logic                              issue;

  assign ring_mask = ~({RingIndexWidth{1'b1}} << cfg_i.dring_log2);
  assign slot = fetch_q & ring_mask;
  assign ring_size = SlotWidth'(1) << cfg_i.dring_log2;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q  <= '0;
      to_end_q <= '0;
      addr_q   <= '0;
    end else begin
      avail_q  <= cfg_i.dring_prod - fetch_q;
      to_end_q <= ring_size - SlotWidth'(slot);
      addr_q   <= cfg_i.dring_base + (AddrWidth'(slot) << DescBytesLog2);
    end
  end

  function automatic fetch_count_t clamp(index_t value);
    return (value >= RingIndexWidth'(MaxFetch)) ? fetch_count_t'(MaxFetch) : fetch_count_t'(value);
  endfunction

  function automatic fetch_count_t clamp_less(index_t value);
    return (value >= RingIndexWidth'(MaxFetch)) ? fetch_count_t'(MaxFetch - 1) :
        fetch_count_t'(value) - 1'b1;
  endfunction

  assign avail_clamped      = clamp(avail_q);
  assign to_end_clamped     = clamp(RingIndexWidth'(to_end_q));
  assign credit_clamped     = clamp(RingIndexWidth'(credit_q));
  assign avail_less         = clamp_less(avail_q);
  assign to_end_less        = clamp_less(RingIndexWidth'(to_end_q));
  assign credit_less        = clamp_less(RingIndexWidth'(credit_q));

  // smallest of three, compares side by side
  assign end_below_avail    = to_end_clamped < avail_clamped;
  assign credit_below_avail = credit_clamped < avail_clamped;
  assign credit_below_end   = credit_clamped < to_end_clamped;

  always_comb begin
    target_next = avail_clamped;
    count_less_next = avail_less;
    credit_below_target = credit_below_avail;
    if (end_below_avail) begin
      target_next = to_end_clamped;
      count_less_next = to_end_less;
      credit_below_target = credit_below_end;
    end

    count_next = target_next;
    if (credit_below_target) begin
      count_next = credit_clamped;
      count_less_next = credit_less;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      target_q     <= '0;
      count_q      <= '0;
      count_less_q <= '1;
      fetch_addr_q <= '0;
    end else begin
      target_q     <= target_next;
      count_q      <= count_next;
      count_less_q <= count_less_next;
      fetch_addr_q <= addr_q;
    end
  end

  // beat assembly
  logic                 beat_take;
  logic                 beat_phase_q;
  logic [DataWidth-1:0] low_beat_q;
  logic                 low_error_q;
  logic                 head_discard;
  logic                 desc_done;
  logic                 fetch_end;
  logic                 short_end;
  logic                 job_pop;

  assign beat_take = rd_data_valid_i && rd_data_ready_o;
  assign head_discard = fetch_list_q[0].discard;
  assign desc_done = beat_take && beat_phase_q && !head_discard;
  assign fetch_end = beat_take && rd_data_i.last;
  assign job_pop = job_valid_o && job_ready_i;

  // head fetch balance
  fetch_count_t owed_q;
  fetch_count_t owed_less_q;
  fetch_count_t owed_more_q;
  fetch_count_t missing;
  fetch_count_t returned;
  fetch_count_t taken;
  fetch_count_t head_next;

  // The owed count of the head fetch is held with its neighbours one lower and one higher, and
  // count_q with count_q - 1. A descriptor or a job pop in the same cycle then selects one of
  // them, which keeps the credit update to a single adder.
  assign missing = desc_done ? owed_less_q : owed_q;

  always_comb begin
    returned = fetch_count_t'(job_pop);
    if (fetch_end) begin
      if (desc_done == job_pop) begin
        returned = owed_q;
      end else if (desc_done) begin
        returned = owed_less_q;
      end else begin
        returned = owed_more_q;
      end
    end
  end

  assign taken = job_pop ? count_less_q : count_q;
  assign head_next = fetch_list_q[1].count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q      <= '0;
      owed_less_q <= '1;
      owed_more_q <= fetch_count_t'(1);
    end else if (fetch_end) begin
      owed_q      <= head_next;
      owed_less_q <= head_next - 1'b1;
      owed_more_q <= head_next + 1'b1;
    end else if (issue && !fetch_list_q[0].valid) begin
      owed_q      <= count_q;
      owed_less_q <= count_less_q;
      owed_more_q <= count_q + 1'b1;
    end else if (desc_done) begin
      owed_q      <= owed_less_q;
      owed_less_q <= owed_less_q - 1'b1;
      owed_more_q <= owed_q;
    end
  end

  // A fetch cut short by a read error leaves its tail unread. The fetch index falls back to the
  // consumer index, and a fetch issued behind it is read and dropped because its slots now
  // follow the refetched tail.
  assign short_end = fetch_end && !head_discard && (missing != '0);

  // count_q lags fetch_q and credit_q by two cycles, so a decision waits for it to settle after
  // every change of fetch_q and while disabled. A late DRING_PROD or credit only makes it smaller.
  // A fetch cut down by credits waits for the checks to empty and for half the queue, which keeps
  // bursts long without starving a slow consumer. No fetch is issued in the cycle a fetch ends,
  // so a short end drops exactly the fetches issued before it.
  assign list_room = !fetch_list_q[MaxOutstanding-1].valid;
  assign issue = !rd_req_valid_q && list_room && !fetch_end && cfg_i.enable && (settle_q == '0) &&
      (count_q != '0) &&
      ((count_q == target_q) || ((count_q >= fetch_count_t'(HalfFetch)) && !check_busy));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_beat_q  <= '0;
      low_error_q <= 1'b0;
    end else if (beat_take && !beat_phase_q) begin
      low_beat_q  <= rd_data_i.data;
      low_error_q <= rd_data_i.error;
    end
  end

  // fetch list
  fetch_t [MaxOutstanding-1:0] list_popped;
  fetch_t                      list_entry;

  always_comb begin
    list_popped = fetch_list_q;
    if (fetch_end) begin
      for (int k = 0; k < MaxOutstanding - 1; k++) begin
        list_popped[k] = fetch_list_q[k+1];
      end
      list_popped[MaxOutstanding-1] = '0;
    end
    if (short_end) begin
      for (int k = 0; k < MaxOutstanding; k++) begin
        list_popped[k].discard = list_popped[k].valid;
      end
    end

    list_entry.valid   = 1'b1;
    list_entry.discard = 1'b0;
    list_entry.count   = count_q;
  end

  // fetch control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_list_q   <= '0;
      fetch_q        <= '0;
      cons_q         <= '0;
      seq_q          <= '0;
      credit_q       <= credit_t'(Depth);
      settle_q       <= settle_t'(SettleCycles);
      data_ready_q   <= 1'b0;
      rd_req_valid_q <= 1'b0;
      beat_phase_q   <= 1'b0;
    end else begin
      data_ready_q <= 1'b1;

      if (!cfg_i.enable || issue || short_end) begin
        settle_q <= settle_t'(SettleCycles);
      end else if (settle_q != '0) begin
        settle_q <= settle_q - 1'b1;
      end

      if (issue) begin
        credit_q <= credit_q - credit_t'(taken);
      end else begin
        credit_q <= credit_q + credit_t'(returned);
      end

      if (desc_done) begin
        cons_q <= cons_q + 1'b1;
        seq_q  <= seq_q + 1'b1;
      end

      if (beat_take) begin
        beat_phase_q <= !beat_phase_q && !rd_data_i.last;
      end

      fetch_list_q <= list_popped;
      if (issue) begin
        if (!list_popped[0].valid) begin
          fetch_list_q[0] <= list_entry;
        end else begin
          fetch_list_q[1] <= list_entry;
        end
      end

      if (rd_req_valid_q && rd_req_ready_i) begin
        rd_req_valid_q <= 1'b0;
      end
      if (issue) begin
        rd_req_valid_q <= 1'b1;
      end

      if (short_end) begin
        fetch_q <= cons_q + RingIndexWidth'(desc_done);
      end else if (issue) begin
        fetch_q <= fetch_q + RingIndexWidth'(count_q);
      end

      if (cfg_i.dring_clear) begin
        fetch_q <= '0;
        cons_q  <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_req_q <= '0;
    end else if (issue) begin
      rd_req_q.addr <= fetch_addr_q;
      rd_req_q.beats <= DmaBeatsWidth'(count_q) << 1;
      rd_req_q.stride <= StrideWidth'(1);
      rd_req_q.tag <= '0;
    end
  end

  assign rd_req_valid_o  = rd_req_valid_q;
  assign rd_req_o        = rd_req_q;
  assign rd_data_ready_o = data_ready_q;
  assign dring_cons_o    = cons_q;

  // checks
  logic     check_valid;
  ppl_job_t check_job;
  // the fill level and ready of the queue are checked by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic     fifo_ready;
  credit_t  fifo_count;
  /* verilator lint_on UNUSEDSIGNAL */

  ppl_job_queue_check u_check (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (desc_done),
      .desc_i       (ppl_desc_t'({rd_data_i.data, low_beat_q})),
      .fetch_error_i(low_error_q || rd_data_i.error),
      .desc_index_i (cons_q),
      .seq_i        (seq_q),
      .valid_o      (check_valid),
      .job_o        (check_job),
      .busy_o       (check_busy)
  );

  // prefetch queue, never full on a push because every entry holds a credit
  ppl_fifo #(
      .T    (ppl_job_t),
      .Depth(Depth)
  ) u_prefetch (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(check_valid),
      .ready_o(fifo_ready),
      .data_i (check_job),
      .valid_o(job_valid_o),
      .ready_i(job_ready_i),
      .data_o (job_o),
      .count_o(fifo_count)
  );

  assign busy_o = fetch_list_q[0].valid || check_busy || job_valid_o;

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o && !rd_req_ready_i |=> rd_req_valid_o && $stable(
      rd_req_o
  ));

  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_o && !job_ready_i |=> job_valid_o && $stable(
      job_o
  ));

  a_no_push_when_full :
  assert property (@(posedge clk_i) disable iff (!rst_ni) check_valid |-> fifo_ready);

  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= credit_t'(Depth));

  a_credit_covers_fifo :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(credit_q) + int'(fifo_count) <= int'(Depth));

  // descriptors between the read data and the queue
  int unsigned checks_inflight;
  int unsigned reserved;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_inflight <= 0;
    end else begin
      checks_inflight <= checks_inflight + int'(desc_done) - int'(check_valid);
    end
  end

  assign reserved = (fetch_list_q[0].valid ? int'(owed_q) : 0) +
      (fetch_list_q[1].valid ? int'(fetch_list_q[1].count) : 0);

  a_credit_conserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      int'(credit_q) + int'(fifo_count) + checks_inflight + reserved == int'(Depth));

  a_list_packed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_list_q[1].valid |-> fetch_list_q[0].valid);

  a_request_listed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid_o |-> fetch_list_q[0].valid);

  // the newest fetch may still be waiting on its request, so it cannot receive yet
  a_beats_only_when_issued :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      beat_take |-> fetch_list_q[0].valid && !(rd_req_valid_o && !fetch_list_q[1].valid));

  a_whole_descriptors :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_end |-> beat_phase_q);

  a_own_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni) beat_take |-> rd_data_i.tag == '0);

  a_owed_bounded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fetch_list_q[0].valid |-> owed_q <= fetch_list_q[0].count);

  a_owed_neighbours :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      owed_less_q == fetch_count_t'(owed_q - 1'b1) && owed_more_q == fetch_count_t'(owed_q + 1'b1));

  a_count_less :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      count_less_q == fetch_count_t'(count_q - 1'b1));

  a_settle_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) settle_q <= settle_t'(SettleCycles));

  a_fetch_bounds :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> count_q <= fetch_count_t'(MaxFetch) && credit_t'(count_q) <= credit_q);

  a_no_wrap_in_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rd_req_valid_o |-> rd_req_o.beats <= DmaBeatsWidth'(2 * MaxFetch) && rd_req_o.beats != '0);

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cfg_i.dring_clear |-> !fetch_list_q[0].valid && !cfg_i.enable);

  a_no_fetch_past_prod :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      issue |-> RingIndexWidth'(count_q) <= cfg_i.dring_prod - fetch_q);
`endif

endmodule
