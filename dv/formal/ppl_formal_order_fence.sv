module ppl_formal_order_fence
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
#(
    // zero leaves the bus, software and the stages around the load free, otherwise every one
    // of them answers within BusLatency cycles
    parameter int unsigned BusLatency = 0,
    // cycles from the last earlier record's write response to the fenced job's read request
    parameter int unsigned FenceBound = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // sampled in reset, the latency limits and the release check apply to runs where it is high
    input logic bounded_i,

    // free choices of the jobs
    input logic new_i,
    input logic fence_i,
    input logic reject_i,

    // free choices of the sample reads and the buffer pool
    input logic                   req_ready_i,
    input logic                   beat_go_i,
    input logic                   beat_error_i,
    input logic                   cut_i,
    input logic                   claim_ready_i,
    input logic [BufferWidth-1:0] claim_buffer_i,

    // free choices of compute and drain
    input logic result_go_i,
    input logic drain_done_go_i,
    input logic drain_error_i,

    // free choices of the record writes and software
    input logic done_go_i,
    input logic done_error_i,
    input logic free_one_i,
    input logic free_all_i
);

  localparam ppl_cfg_t FormalCfg = '{
      addr_width: DefaultCfg.addr_width,
      data_width: DefaultCfg.data_width,
      id_width: DefaultCfg.id_width,
      lite_addr_width: DefaultCfg.lite_addr_width,
      read_id: 0,
      write_id: 0,
      max_reads: DefaultCfg.max_reads,
      max_writes: 2,
      desc_prefetch: DefaultCfg.desc_prefetch,
      load_contexts: 2,
      token_depth: 2,
      cpl_depth: 1,
      drain_contexts: 1
  };
  localparam int unsigned Contexts = FormalCfg.load_contexts;
  localparam int unsigned MiddleDepth = FormalCfg.drain_contexts + 1;
  localparam int unsigned WaitWidth = 6;
  // a wait counter at this value forces the answer in the same cycle
  localparam int unsigned BusLimit = BusLatency > 0 ? BusLatency - 1 : 0;
  localparam int unsigned AddrSeqShift = 8;
  localparam int unsigned AddrFenceBit = AddrSeqShift + SeqWidth;
  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(job_of(2, 1, 0));
  localparam logic [DmaBeatsWidth-1:0] JobBeats = DmaBeatsWidth'(12 / BeatSamples);

  typedef logic [RingIndexWidth-1:0] index_t;

  logic bounded_q;
  logic bounded;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      bounded_q <= bounded_i;
    end
  end

  assign bounded = BusLatency != 0 && bounded_q;

  // 12-point jobs whose source address carries the fence bit and the seq
  logic                        head_valid_q;
  ppl_planned_t                head_q;
  logic         [SeqWidth-1:0] seq_q;
  logic                        planned_ready;
  logic                        head_loads;

  assign head_loads = new_i && (!head_valid_q || planned_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      seq_q        <= '0;
    end else begin
      if (planned_ready) begin
        head_valid_q <= 1'b0;
      end
      if (head_loads) begin
        head_valid_q <= 1'b1;
        seq_q        <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_loads) begin
      head_q <= '0;
      head_q.job <= job_of(2, 1, 0);
      head_q.job.seq <= seq_q;
      head_q.job.fence <= fence_i;
      head_q.job.error <= reject_i ? ErrSize : ErrNone;
      head_q.job.src_addr <= (AddrWidth'(fence_i) << AddrFenceBit) |
          (AddrWidth'(seq_q) << AddrSeqShift);
      head_q.plan <= reject_i ? '0 : Plan;
    end
  end

  // design under test: the load
  logic                          load_req_valid;
  logic                          load_req_ready;
  ppl_dma_req_t                  load_req;
  logic                          load_data_valid;
  logic                          load_data_ready;
  ppl_dma_rdata_t                load_data;
  logic                          claim_valid;
  logic                          claim_ready;
  logic                          loaded_valid;
  logic                          loaded_ready;
  ppl_loaded_t                   loaded;
  logic                          token_valid;
  logic                          token_ready;
  ppl_result_t                   token;
  logic           [SeqWidth-1:0] owed_seq;

  /* verilator lint_off PINCONNECTEMPTY */
  ppl_load #(
      .Cfg(FormalCfg)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .planned_valid_i (head_valid_q),
      .planned_ready_o (planned_ready),
      .planned_i       (head_q),
      .owed_seq_i      (owed_seq),
      .rd_req_valid_o  (load_req_valid),
      .rd_req_ready_i  (load_req_ready),
      .rd_req_o        (load_req),
      .rd_data_valid_i (load_data_valid),
      .rd_data_ready_o (load_data_ready),
      .rd_data_i       (load_data),
      .claim_valid_o   (claim_valid),
      .claim_ready_i   (claim_ready),
      .claim_buffer_i  (claim_buffer_i),
      .release_valid_o (),
      .release_buffer_o(),
      .write_o         (),
      .loaded_valid_o  (loaded_valid),
      .loaded_ready_i  (loaded_ready),
      .loaded_o        (loaded),
      .token_valid_o   (token_valid),
      .token_ready_i   (token_ready),
      .token_o         (token),
      .busy_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // sample reads in request order, cut short after an error beat as the DMA does
  typedef struct packed {
    logic [DmaTagWidth-1:0]   tag;
    logic                     failed;
    logic [DmaBeatsWidth-1:0] beat;
  } transfer_t;

  transfer_t [ Contexts-1:0] transfers_q;
  logic      [          1:0] count_q;
  logic      [WaitWidth-1:0] req_wait_q;
  logic      [WaitWidth-1:0] beat_wait_q;
  logic      [WaitWidth-1:0] claim_wait_q;
  logic                      req_take;
  logic                      beat_take;
  logic                      beat_last;
  logic                      transfer_end;

  assign load_req_ready = req_ready_i || (bounded && 32'(req_wait_q) >= BusLimit);
  assign req_take = load_req_valid && load_req_ready;
  assign load_data_valid = count_q != '0 &&
      (beat_go_i || (bounded && 32'(beat_wait_q) >= BusLimit));
  assign beat_take = load_data_valid && load_data_ready;
  assign beat_last = (transfers_q[0].beat + 1'b1 == JobBeats) ||
      ((transfers_q[0].failed || beat_error_i) && cut_i);
  assign transfer_end = beat_take && beat_last;
  assign claim_ready = claim_ready_i || (bounded && 32'(claim_wait_q) >= BusLimit);

  always_comb begin
    load_data       = '0;
    load_data.error = beat_error_i;
    load_data.last  = beat_last;
    load_data.tag   = transfers_q[0].tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers_q  <= '0;
      count_q      <= '0;
      req_wait_q   <= '0;
      beat_wait_q  <= '0;
      claim_wait_q <= '0;
    end else begin
      if (beat_take) begin
        transfers_q[0].beat   <= transfers_q[0].beat + 1'b1;
        transfers_q[0].failed <= transfers_q[0].failed || beat_error_i;
      end
      if (transfer_end) begin
        transfers_q[0] <= transfers_q[1];
      end
      if (req_take) begin
        transfers_q[32'(count_q)-32'(transfer_end)] <= '{
            tag: load_req.tag,
            failed: 1'b0,
            beat: '0
        };
      end
      count_q <= count_q + 2'(req_take) - 2'(transfer_end);

      req_wait_q <= (load_req_valid && !load_req_ready) ? req_wait_q + 1'b1 : '0;
      beat_wait_q <= (count_q != '0 && !beat_take) ? beat_wait_q + 1'b1 : '0;
      claim_wait_q <= (claim_valid && !claim_ready) ? claim_wait_q + 1'b1 : '0;
    end
  end

  // compute and drain, in order, with drain write completions that may run ahead of results
  logic                          middle_push;
  logic                          middle_valid;
  logic                          middle_hold_q;
  ppl_result_t                   middle_entry;
  ppl_result_t                   middle_head;
  logic                          result_valid;
  logic                          result_ready;
  logic          [          3:0] undrained_q;
  logic          [WaitWidth-1:0] result_wait_q;
  logic          [WaitWidth-1:0] drain_wait_q;
  logic                          drain_done_valid;
  ppl_dma_done_t                 drain_done;

  always_comb begin
    middle_entry            = '0;
    middle_entry.seq        = loaded.job.seq;
    middle_entry.desc_index = loaded.job.desc_index;
    middle_entry.tag        = loaded.job.tag;
  end

  /* verilator lint_off PINCONNECTEMPTY */
  ppl_fifo #(
      .T    (ppl_result_t),
      .Depth(MiddleDepth)
  ) u_middle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(loaded_valid),
      .ready_o(loaded_ready),
      .data_i (middle_entry),
      .valid_o(middle_valid),
      .ready_i(result_valid && result_ready),
      .data_o (middle_head),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  assign middle_push = loaded_valid && loaded_ready;
  assign result_valid = middle_valid && (middle_hold_q || result_go_i ||
      (bounded && 32'(result_wait_q) >= BusLimit));
  assign drain_done_valid = undrained_q != '0 && (drain_done_go_i ||
      (bounded && 32'(drain_wait_q) >= BusLimit));
  assign drain_done.error = drain_error_i;
  assign drain_done.tag = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      middle_hold_q <= 1'b0;
      undrained_q   <= '0;
      result_wait_q <= '0;
      drain_wait_q  <= '0;
    end else begin
      middle_hold_q <= result_valid && !result_ready;
      undrained_q   <= undrained_q + 4'(middle_push) - 4'(drain_done_valid);
      result_wait_q <= (middle_valid && !result_valid) ? result_wait_q + 1'b1 : '0;
      drain_wait_q  <= (undrained_q != '0 && !drain_done_valid) ? drain_wait_q + 1'b1 : '0;
    end
  end

  // design under test: the completion stage, which gives the load its owed seq
  ppl_regs_cfg_t                       cfg;
  logic                                wr_req_valid;
  logic                                wr_req_ready;
  ppl_dma_req_t                        wr_req;
  logic                                wr_data_valid;
  logic                                wr_data_ready;
  ppl_dma_wdata_t                      wr_data;
  logic                                done_valid;
  ppl_dma_done_t                       done;
  logic           [RingIndexWidth-1:0] cring_prod;
  logic                                busy;

  /* verilator lint_off PINCONNECTEMPTY */
  ppl_completion #(
      .Cfg(FormalCfg)
  ) u_completion (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .cfg_i             (cfg),
      .result_valid_i    (result_valid),
      .result_ready_o    (result_ready),
      .result_i          (middle_head),
      .token_valid_i     (token_valid),
      .token_ready_o     (token_ready),
      .token_i           (token),
      .drain_done_valid_i(drain_done_valid),
      .drain_done_i      (drain_done),
      .wr_req_valid_o    (wr_req_valid),
      .wr_req_ready_i    (wr_req_ready),
      .wr_req_o          (wr_req),
      .wr_data_valid_o   (wr_data_valid),
      .wr_data_ready_i   (wr_data_ready),
      .wr_data_o         (wr_data),
      .done_valid_i      (done_valid),
      .done_i            (done),
      .cring_prod_o      (cring_prod),
      .cpl_done_o        (),
      .cpl_error_o       (),
      .cpl_error_index_o (),
      .busy_o            (busy),
      .owed_seq_o        (owed_seq)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // record writes and software on a ring of two records
  logic     record_valid;
  ppl_cpl_t record;
  index_t   record_number;
  index_t   done_number;
  logic     ring_full;

  ppl_formal_order_records #(
      .BusLatency     (BusLatency),
      .SoftwareLatency(BusLatency),
      .FixedLog2      (1),
      .Checks         (1'b0)
  ) u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bounded_i      (bounded),
      .req_ready_i    (1'b1),
      .data_ready_i   (1'b1),
      .done_go_i      (done_go_i),
      .done_error_i   (done_error_i),
      .free_one_i     (free_one_i),
      .free_all_i     (free_all_i),
      .clear_i        (1'b0),
      .log2_i         ('0),
      .base_i         ('0),
      .quiet_i        (1'b0),
      .wr_req_valid_i (wr_req_valid),
      .wr_req_ready_o (wr_req_ready),
      .wr_req_i       (wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i      (wr_data),
      .done_valid_o   (done_valid),
      .done_o         (done),
      .cring_prod_i   (cring_prod),
      .owed_seq_i     (owed_seq),
      .busy_i         (busy),
      .cfg_o          (cfg),
      .record_valid_o (record_valid),
      .record_o       (record),
      .record_number_o(record_number),
      .done_number_o  (done_number),
      .ring_full_o    (ring_full)
  );

  // jobs in the load that still owe their read request, oldest first
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic fence;
    logic reject;
  } pending_t;

  pending_t [Contexts:0] pending_q;
  logic     [       1:0] pending_count_q;
  logic                  request_seen_q;
  logic                  push_pending;
  logic                  pop_pending;
  pending_t              oldest;

  assign push_pending = head_valid_q && planned_ready;
  assign oldest = pending_q[0];
  assign pop_pending = pending_count_q != '0 &&
      (oldest.reject || (load_req_valid && !request_seen_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q       <= '0;
      pending_count_q <= '0;
      request_seen_q  <= 1'b0;
    end else begin
      if (pop_pending) begin
        for (int k = 0; k < Contexts; k++) pending_q[k] <= pending_q[k+1];
      end
      if (push_pending) begin
        pending_q[32'(pending_count_q)-32'(pop_pending)] <= '{
            seq: head_q.job.seq,
            fence: head_q.job.fence,
            reject: head_q.job.error != ErrNone
        };
      end
      pending_count_q <= pending_count_q + 2'(push_pending) - 2'(pop_pending);
      request_seen_q  <= load_req_valid && !load_req_ready;
    end
  end

  // The request of a fenced job waits for the write response of every earlier record, and the
  // requests leave in job order.
  logic [SeqWidth-1:0] request_seq;
  logic                request_fenced;
  logic                fence_ok;
  logic                issue_order_ok;

  assign request_seq = load_req.addr[AddrSeqShift+:SeqWidth];
  assign request_fenced = load_req.addr[AddrFenceBit];
  assign fence_ok = !load_req_valid || !request_fenced || SeqWidth'(done_number) == request_seq;
  assign issue_order_ok = !load_req_valid || request_seen_q ||
      (pending_count_q != '0 && !oldest.reject && oldest.seq == request_seq &&
      oldest.fence == request_fenced);

  // release: once every earlier record has its response, the fenced job's request follows
  logic                 fence_open;
  logic [WaitWidth-1:0] release_wait_q;
  logic                 release_ok;

  assign fence_open = pending_count_q != '0 && oldest.fence && !oldest.reject &&
      SeqWidth'(done_number) == oldest.seq && !load_req_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_wait_q <= '0;
    end else if (!fence_open) begin
      release_wait_q <= '0;
    end else if (release_wait_q != '1) begin
      release_wait_q <= release_wait_q + 1'b1;
    end
  end

  assign release_ok = !bounded || 32'(release_wait_q) <= FenceBound;

  // a fenced job released after the completion ring was full while it waited
  logic full_while_fenced_q;
  logic released_after_full;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_while_fenced_q <= 1'b0;
    end else if (pending_count_q != '0 && oldest.fence && !oldest.reject && ring_full) begin
      full_while_fenced_q <= 1'b1;
    end
  end

  assign released_after_full = full_while_fenced_q && load_req_valid && !request_seen_q &&
      request_fenced;

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
  end

  always_comb begin
    if (rst_ni) begin
      assert (fence_ok);
      assert (issue_order_ok);
      assert (release_ok);
      cover (released_after_full);
    end
  end
`else
  int failures = 0;
  int releases_after_full = 0;
  int fenced_requests = 0;

  a_fence_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_req_valid && request_fenced |-> SeqWidth'(done_number) == request_seq)
  else failures++;

  a_fence_safe :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_ok)
  else failures++;

  a_release_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok)
  else failures++;

  a_issue_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_order_ok)
  else failures++;

  a_fence_released :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      bounded && fence_open |-> ##[1:FenceBound+1] load_req_valid)
  else failures++;

  always_ff @(posedge clk_i) begin
    if (rst_ni && released_after_full) begin
      releases_after_full <= releases_after_full + 1;
    end
    if (rst_ni && load_req_valid && !request_seen_q && request_fenced) begin
      fenced_requests <= fenced_requests + 1;
    end
  end
`endif

endmodule
