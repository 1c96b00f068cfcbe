module ppl_formal_order_queue
  import ppl_pkg::*;
#(
    parameter int unsigned RingLog2   = 2,
    // zero leaves the bus, software and the load stage free, otherwise each answers within
    // BusLatency cycles and the consumer index advances within QueueBound cycles
    parameter int unsigned BusLatency = 0,
    parameter int unsigned QueueBound = 0,
    parameter int unsigned Prefetch   = 2
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of software, the bus and the load stage
    input logic                enable_i,
    input logic                post_i,
    input logic                fill_i,
    input logic                req_ready_i,
    input logic                beat_go_i,
    input logic                beat_error_i,
    input logic                cut_i,
    input logic [TagWidth-1:0] garbage_i,
    input logic                job_ready_i
);

  localparam ppl_cfg_t FormalCfg = '{
      addr_width: DefaultCfg.addr_width,
      data_width: DefaultCfg.data_width,
      id_width: DefaultCfg.id_width,
      lite_addr_width: DefaultCfg.lite_addr_width,
      read_id: 0,
      write_id: 0,
      max_reads: DefaultCfg.max_reads,
      max_writes: DefaultCfg.max_writes,
      desc_prefetch: Prefetch,
      load_contexts: DefaultCfg.load_contexts,
      token_depth: DefaultCfg.token_depth,
      cpl_depth: DefaultCfg.cpl_depth,
      drain_contexts: DefaultCfg.drain_contexts
  };
  localparam bit Bounded = BusLatency != 0;
  localparam int unsigned Transfers = 2;
  localparam int unsigned WaitWidth = 6;
  // a wait counter at this value forces the answer in the same cycle
  localparam int unsigned BusLimit = BusLatency > 0 ? BusLatency - 1 : 0;
  localparam logic [RingIndexWidth-1:0] RingMask = RingIndexWidth'((1 << RingLog2) - 1);

  typedef logic [RingIndexWidth-1:0] index_t;

  // A legal 12-point job with the ring index of its slot as tag. Beats with an error carry a
  // free tag, so a job that hides its fetch error is seen with the wrong tag.
  function automatic ppl_desc_t descriptor(index_t index);
    ppl_desc_t value;
    value            = '0;
    value.p2         = 4'd2;
    value.p3         = 3'd1;
    value.mode       = ModeDynamic;
    value.tag        = index;
    value.src_addr   = 64'h1000;
    value.dst_addr   = 64'h2000;
    value.src_stride = StrideWidth'(1);
    value.dst_stride = StrideWidth'(1);
    return value;
  endfunction

  // software posts one descriptor or fills the ring
  logic          enable;
  index_t        prod_q;
  index_t        cons;
  ppl_regs_cfg_t cfg;

  assign enable = enable_i || Bounded;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q <= '0;
    end else if (fill_i) begin
      prod_q <= cons + RingMask + 1'b1;
    end else if (post_i && index_t'(prod_q - cons) <= RingMask) begin
      prod_q <= prod_q + 1'b1;
    end
  end

  always_comb begin
    cfg = '0;
    cfg.enable = enable;
    cfg.dring_log2 = RingLog2Width'(RingLog2);
    cfg.dring_prod = prod_q;
  end

  // design under test
  logic           rd_req_valid;
  logic           rd_req_ready;
  ppl_dma_req_t   rd_req;
  logic           rd_data_valid;
  logic           rd_data_ready;
  ppl_dma_rdata_t rd_data;
  logic           job_valid;
  logic           job_ready;
  ppl_job_t       job;

  /* verilator lint_off PINCONNECTEMPTY */
  ppl_job_queue #(
      .Cfg(FormalCfg)
  ) u_job_queue (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .cfg_i          (cfg),
      .dring_cons_o   (cons),
      .busy_o         (),
      .rd_req_valid_o (rd_req_valid),
      .rd_req_ready_i (rd_req_ready),
      .rd_req_o       (rd_req),
      .rd_data_valid_i(rd_data_valid),
      .rd_data_ready_o(rd_data_ready),
      .rd_data_i      (rd_data),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_o          (job)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // read client of the DMA, transfers in order
  typedef struct packed {
    index_t slot;
    logic [DmaBeatsWidth-1:0] beats;
  } transfer_t;

  transfer_t [    Transfers-1:0] transfers_q;
  logic      [              1:0] count_q;
  logic      [DmaBeatsWidth-1:0] beat_q;
  logic                          failed_q;
  logic      [    WaitWidth-1:0] req_wait_q;
  logic      [    WaitWidth-1:0] beat_wait_q;
  logic      [    WaitWidth-1:0] job_wait_q;
  logic                          req_take;
  logic                          beat_take;
  logic                          beat_error;
  logic                          beat_last;
  logic                          transfer_end;
  index_t                        beat_slot;
  index_t                        beat_index;
  ppl_desc_t                     beat_desc;

  assign rd_req_ready = req_ready_i || (Bounded && 32'(req_wait_q) >= BusLimit);
  assign req_take = rd_req_valid && rd_req_ready;
  assign rd_data_valid = count_q != '0 && (beat_go_i || (Bounded && 32'(beat_wait_q) >= BusLimit));
  assign beat_take = rd_data_valid && rd_data_ready;
  assign job_ready = job_ready_i || (Bounded && 32'(job_wait_q) >= BusLimit);

  // After an error the DMA ends the transfer with its newest burst, at any descriptor boundary.
  assign beat_error = beat_error_i;
  assign beat_last = (beat_q + 1'b1 == transfers_q[0].beats) ||
      (beat_q[0] && (failed_q || beat_error) && cut_i);
  assign transfer_end = beat_take && beat_last;

  // the newest descriptor posted to the slot of this beat
  assign beat_slot = (transfers_q[0].slot + index_t'(beat_q >> 1)) & RingMask;
  assign beat_index = prod_q - 1'b1 - ((prod_q - 1'b1 - beat_slot) & RingMask);
  assign beat_desc = descriptor(beat_error ? garbage_i : beat_index);

  always_comb begin
    rd_data       = '0;
    rd_data.data  = beat_q[0] ? beat_desc[2*DataWidth-1:DataWidth] : beat_desc[DataWidth-1:0];
    rd_data.error = beat_error;
    rd_data.last  = beat_last;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers_q <= '0;
      count_q     <= '0;
      beat_q      <= '0;
      failed_q    <= 1'b0;
      req_wait_q  <= '0;
      beat_wait_q <= '0;
      job_wait_q  <= '0;
    end else begin
      if (transfer_end) begin
        transfers_q[0] <= transfers_q[1];
      end
      if (req_take) begin
        transfers_q[32'(count_q)-32'(transfer_end)].slot  <= index_t'(rd_req.addr >> 5);
        transfers_q[32'(count_q)-32'(transfer_end)].beats <= rd_req.beats;
      end
      count_q <= count_q + 2'(req_take) - 2'(transfer_end);

      if (beat_take) begin
        beat_q   <= beat_last ? '0 : beat_q + 1'b1;
        failed_q <= !beat_last && (failed_q || beat_error);
      end

      req_wait_q  <= (rd_req_valid && !rd_req_ready) ? req_wait_q + 1'b1 : '0;
      beat_wait_q <= (count_q != '0 && !beat_take) ? beat_wait_q + 1'b1 : '0;
      job_wait_q  <= (job_valid && !job_ready) ? job_wait_q + 1'b1 : '0;
    end
  end

  // jobs in ring order from consecutive ring indices, each with its own descriptor
  index_t jobs_q;
  logic   job_take;
  logic   order_ok;
  logic   request_ok;
  logic   room_ok;

  assign job_take = job_valid && job_ready;
  assign order_ok = !job_valid || (job.desc_index == jobs_q && job.seq == SeqWidth'(jobs_q) &&
      job.tag == (job.error == ErrFetch ? '0 : jobs_q));
  assign request_ok = !rd_req_valid || (rd_req.addr[4:0] == '0 && rd_req.beats[0] == 1'b0 &&
      rd_req.beats != '0 && rd_req.beats <= DmaBeatsWidth'(2 * FormalCfg.desc_prefetch) &&
      32'(rd_req.addr >> 5) + 32'(rd_req.beats >> 1) <= (1 << RingLog2));
  assign room_ok = !req_take || count_q < 2'(Transfers) || transfer_end;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else begin
      jobs_q <= jobs_q + index_t'(job_take);
    end
  end

  // progress: while a posted descriptor has not arrived, DRING_CONS moves within QueueBound
  logic   [WaitWidth-1:0] cons_wait_q;
  index_t                 cons_q;
  logic                   progress_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cons_wait_q <= '0;
      cons_q      <= '0;
    end else begin
      cons_q <= cons;
      if (cons != cons_q || prod_q == cons) begin
        cons_wait_q <= '0;
      end else if (cons_wait_q != '1) begin
        cons_wait_q <= cons_wait_q + 1'b1;
      end
    end
  end

  assign progress_ok = !Bounded || 32'(cons_wait_q) <= QueueBound;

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
      assert (order_ok);
      assert (request_ok);
      assert (room_ok);
      assert (progress_ok);
    end
  end

  // The credits are counted inside the queue, because a lost credit only slows the fetches and
  // the ring order stays intact.
  logic [2:0] checks_q;
  int         held;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      checks_q <= '0;
    end else begin
      checks_q <= checks_q + 3'(u_job_queue.desc_done) - 3'(u_job_queue.check_valid);
    end
  end

  assign held = int'(u_job_queue.credit_q) + int'(u_job_queue.fifo_count) + int'(checks_q) +
      (u_job_queue.fetch_list_q[0].valid ? int'(u_job_queue.owed_q) : 0) +
      (u_job_queue.fetch_list_q[1].valid ? int'(u_job_queue.fetch_list_q[1].count) : 0);

  always_comb begin
    if (rst_ni) begin
      assert (held == int'(Prefetch));
    end
  end

  // dropped fetch ends as a job leaves
  always_comb begin
    if (rst_ni) begin
      cover (transfer_end && job_take && u_job_queue.head_discard);
    end
  end
`else
  int failures = 0;
  int jobs_checked = 0;
  int cut_transfers = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && job_take) begin
      jobs_checked <= jobs_checked + 1;
    end
    if (rst_ni && transfer_end && beat_q + 1'b1 != transfers_q[0].beats) begin
      cut_transfers <= cut_transfers + 1;
    end
  end

  a_job_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_valid |-> order_ok)
  else failures++;

  a_request_in_ring :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rd_req_valid |-> request_ok)
  else failures++;

  a_two_fetches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_take |-> room_ok)
  else failures++;

  a_cons_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) progress_ok)
  else failures++;

  a_cons_moves :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      Bounded && prod_q != cons |-> ##[1:QueueBound+1] (cons != cons_q || prod_q == cons))
  else failures++;
`endif

endmodule
