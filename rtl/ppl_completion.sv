module ppl_completion
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    // the descriptor ring fields of the configuration are not used here
    /* verilator lint_off UNUSEDSIGNAL */
    input ppl_regs_cfg_t cfg_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // drained jobs, error tokens and the drain's write responses
    input  logic          result_valid_i,
    output logic          result_ready_o,
    input  ppl_result_t   result_i,
    input  logic          token_valid_i,
    output logic          token_ready_o,
    input  ppl_result_t   token_i,
    input  logic          drain_done_valid_i,
    // the drain's own tag is not needed because its responses come back in order
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_dma_done_t drain_done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // record writes
    output logic           wr_req_valid_o,
    input  logic           wr_req_ready_i,
    output ppl_dma_req_t   wr_req_o,
    output logic           wr_data_valid_o,
    input  logic           wr_data_ready_i,
    output ppl_dma_wdata_t wr_data_o,
    input  logic           done_valid_i,
    // the tag is checked by the assertions only
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_dma_done_t  done_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // status
    output logic [RingIndexWidth-1:0] cring_prod_o,
    output logic                      cpl_done_o,
    output logic                      cpl_error_o,
    output logic [RingIndexWidth-1:0] cpl_error_index_o,
    output logic                      busy_o,

    // seq of the oldest job whose record still owes its write response
    output logic [SeqWidth-1:0] owed_seq_o
);

  localparam int unsigned TokenDepth = Cfg.token_depth;
  localparam int unsigned ResultDepth = Cfg.cpl_depth;
  // Drain writes complete for every job the drain holds, even while its result waits on a full
  // result queue, so the done queue covers the drain's contexts as well, plus one spare.
  localparam int unsigned DoneDepth = Cfg.cpl_depth + Cfg.drain_contexts + 1;
  localparam int unsigned MaxInflight = Cfg.max_writes;
  localparam int unsigned InflightWidth = $clog2(MaxInflight + 1);
  localparam int unsigned RecordBytesLog2 = 4;

  typedef logic [RingIndexWidth-1:0] index_t;

  // input queues
  logic        token_valid;
  logic        token_pop;
  ppl_result_t token_head;
  logic        result_valid;
  logic        result_pop;
  ppl_result_t result_head;
  logic        done_valid;
  // checked by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic        done_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        done_error;

  // the fill levels of the three queues are not needed
  /* verilator lint_off PINCONNECTEMPTY */
  ppl_fifo #(
      .T    (ppl_result_t),
      .Depth(TokenDepth)
  ) u_tokens (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(token_valid_i),
      .ready_o(token_ready_o),
      .data_i (token_i),
      .valid_o(token_valid),
      .ready_i(token_pop),
      .data_o (token_head),
      .count_o()
  );

  ppl_fifo #(
      .T    (ppl_result_t),
      .Depth(ResultDepth)
  ) u_results (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(result_valid_i),
      .ready_o(result_ready_o),
      .data_i (result_i),
      .valid_o(result_valid),
      .ready_i(result_pop),
      .data_o (result_head),
      .count_o()
  );

  ppl_fifo #(
      .T    (logic),
      .Depth(DoneDepth)
  ) u_drain_done (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(drain_done_valid_i),
      .ready_o(done_ready),
      .data_i (drain_done_i.error),
      .valid_o(done_valid),
      .ready_i(result_pop),
      .data_o (done_error),
      .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // record selection
  logic         [     SeqWidth-1:0] next_seq_q;
  index_t                           write_index_q;
  index_t                           prod_q;
  logic         [InflightWidth-1:0] inflight_q;
  logic                             req_valid_q;
  logic                             data_valid_q;
  ppl_dma_req_t                     req_q;
  ppl_cpl_t                         record_q;

  index_t                           ring_mask;
  index_t                           occupancy;
  logic                             ring_full;
  logic                             req_free;
  logic                             data_free;
  logic                             token_pick;
  logic                             result_pick;
  logic                             start;
  // the seq of the chosen entry is checked by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  ppl_result_t                      chosen;
  /* verilator lint_on UNUSEDSIGNAL */
  ppl_err_e                         chosen_error;
  logic                             keep_stats;
  index_t                           slot;

  assign ring_mask = ~({RingIndexWidth{1'b1}} << cfg_i.cring_log2);
  assign occupancy = write_index_q - cfg_i.cring_cons;
  assign ring_full = (occupancy & ~ring_mask) != '0;

  assign token_pick = token_valid && (token_head.seq == next_seq_q);
  assign result_pick = result_valid && done_valid && (result_head.seq == next_seq_q);
  assign req_free = !req_valid_q || wr_req_ready_i;
  assign data_free = !data_valid_q || wr_data_ready_i;
  assign start = (token_pick || result_pick) && !ring_full && req_free && data_free &&
      (inflight_q != InflightWidth'(MaxInflight));
  assign token_pop = start && token_pick;
  assign result_pop = start && result_pick;

  always_comb begin
    chosen = token_pick ? token_head : result_head;
    chosen_error = chosen.error;
    if (result_pick && done_error) begin
      chosen_error = ErrDrain;
    end
    keep_stats = (chosen_error == ErrNone) || (chosen_error == ErrDrain);
  end

  assign slot = write_index_q & ring_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_seq_q    <= '0;
      write_index_q <= '0;
      req_valid_q   <= 1'b0;
      data_valid_q  <= 1'b0;
    end else begin
      if (start) begin
        next_seq_q    <= next_seq_q + 1'b1;
        write_index_q <= write_index_q + 1'b1;
        req_valid_q   <= 1'b1;
        data_valid_q  <= 1'b1;
      end else begin
        if (wr_req_ready_i) begin
          req_valid_q <= 1'b0;
        end
        if (wr_data_ready_i) begin
          data_valid_q <= 1'b0;
        end
      end

      if (cfg_i.cring_clear) begin
        write_index_q <= '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q.addr <= '0;
      req_q.beats <= DmaBeatsWidth'(1);
      req_q.stride <= StrideWidth'(1);
      req_q.tag <= '0;
    end else if (start) begin
      req_q.addr <= cfg_i.cring_base + (AddrWidth'(slot) << RecordBytesLog2);
      req_q.beats <= DmaBeatsWidth'(1);
      req_q.stride <= StrideWidth'(1);
      req_q.tag <= '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (start) begin
      record_q <= '0;
      record_q.phase <= !write_index_q[cfg_i.cring_log2];
      record_q.error <= chosen_error;
      record_q.tag <= chosen.tag;
      record_q.desc_index <= chosen.desc_index;
      if (keep_stats) begin
        record_q.exponent  <= chosen.exponent;
        record_q.peak      <= chosen.peak;
        record_q.sat_count <= chosen.sat_count;
      end
    end
  end

  assign wr_req_valid_o = req_valid_q;
  assign wr_req_o = req_q;
  assign wr_data_valid_o = data_valid_q;
  assign wr_data_o.data = record_q;
  assign wr_data_o.strb = '1;
  assign wr_data_o.last = 1'b1;

  // record write responses, which return in order
  logic cpl_done_q;
  logic cpl_error_q;
  index_t cpl_error_index_q;
  logic [SeqWidth-1:0] owed_seq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prod_q            <= '0;
      inflight_q        <= '0;
      cpl_done_q        <= 1'b0;
      cpl_error_q       <= 1'b0;
      cpl_error_index_q <= '0;
      owed_seq_q        <= '0;
    end else begin
      cpl_done_q  <= done_valid_i;
      cpl_error_q <= done_valid_i && done_i.error;

      if (done_valid_i) begin
        prod_q <= prod_q + 1'b1;
        cpl_error_index_q <= prod_q;
        owed_seq_q <= owed_seq_q + 1'b1;
      end

      inflight_q <= inflight_q + InflightWidth'(start) - InflightWidth'(done_valid_i);

      if (cfg_i.cring_clear) begin
        prod_q <= '0;
      end
    end
  end

  assign cring_prod_o = prod_q;
  assign cpl_done_o = cpl_done_q;
  assign cpl_error_o = cpl_error_q;
  assign cpl_error_index_o = cpl_error_index_q;
  assign owed_seq_o = owed_seq_q;
  assign busy_o = token_valid || result_valid || done_valid || (inflight_q != '0);

`ifndef SYNTHESIS
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_req_valid_o && !wr_req_ready_i |=> wr_req_valid_o && $stable(
      wr_req_o
  ));

  a_data_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      wr_data_valid_o && !wr_data_ready_i |=> wr_data_valid_o && $stable(
      wr_data_o
  ));

  a_token_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_i && !token_ready_o |=> token_valid_i && $stable(
      token_i
  ));

  a_result_input_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result_valid_i && !result_ready_o |=> result_valid_i && $stable(
      result_i
  ));

  a_drain_done_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain_done_valid_i |-> done_ready);

  a_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_i |-> inflight_q != '0 && done_i.tag == '0);

  a_one_pick :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(token_pick && result_pick));

  a_chosen_in_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> chosen.seq == next_seq_q);

  a_inflight_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      inflight_q <= InflightWidth'(MaxInflight));

  a_inflight_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      index_t'(write_index_q - prod_q) == index_t'(inflight_q));

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start |-> (write_index_q - cfg_i.cring_cons) < (index_t'(1) << cfg_i.cring_log2));

  // records leave in seq order, so the owed seq trails the next one by the records in flight
  a_owed_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      SeqWidth'(next_seq_q - owed_seq_q) == SeqWidth'(inflight_q));

  a_clear_when_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) cfg_i.cring_clear |-> inflight_q == '0);
`endif

endmodule
