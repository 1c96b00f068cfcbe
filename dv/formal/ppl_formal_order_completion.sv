module ppl_formal_order_completion
  import ppl_pkg::*;
#(
    // zero leaves the bus and software free, otherwise they answer within these many cycles
    parameter int unsigned BusLatency = 0,
    parameter int unsigned SoftwareLatency = 0,
    // cycles from a job's turn to its record's write response
    parameter int unsigned RecordBound = 0,
    // proof group: 1 ring layout, 2 order and content, 3 progress, 0 all of them for simulation
    parameter int unsigned Proof = 0
) (
    input logic clk_i,
    input logic rst_ni,

    // free choices of the jobs and of the stages in front of the completion stage
    input logic                new_i,
    input logic                mark_i,
    input logic                token_i,
    input logic [         3:0] error_i,
    input logic [TagWidth-1:0] tag_i,
    input logic [ExpWidth-1:0] exponent_i,
    input logic [MagWidth-1:0] peak_i,
    input logic [SatWidth-1:0] sat_count_i,
    input logic                result_go_i,
    input logic                drain_done_go_i,
    input logic                drain_error_i,

    // free choices of the write channel and software
    input logic                     req_ready_i,
    input logic                     data_ready_i,
    input logic                     done_go_i,
    input logic                     done_error_i,
    input logic                     free_one_i,
    input logic                     free_all_i,
    input logic                     clear_i,
    input logic [RingLog2Width-1:0] log2_i,
    input logic [    AddrWidth-1:0] base_i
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
      load_contexts: DefaultCfg.load_contexts,
      token_depth: 2,
      cpl_depth: 1,
      drain_contexts: 1
  };
  localparam int unsigned MiddleDepth = FormalCfg.drain_contexts + 1;
  localparam bit Bounded = RecordBound != 0;
  localparam bit RingChecks = Proof == 0 || Proof == 1;
  localparam bit OrderChecks = Proof == 0 || Proof == 2;
  localparam bit ProgressChecks = (Proof == 0 || Proof == 3) && Bounded;
  localparam int unsigned WaitWidth = 7;

  typedef logic [RingIndexWidth-1:0] index_t;

  // Two jobs picked by the free mark input carry marks 1 and 2 in desc_index and every other
  // job carries 0, so the checks hold for every pair of jobs without counting jobs.
  localparam index_t FirstMark = index_t'(1);
  localparam index_t SecondMark = index_t'(2);

  // jobs leave the head in order, errors as tokens and the others towards the drain
  logic                       head_valid_q;
  logic                       head_token_q;
  ppl_result_t                head_q;
  logic        [SeqWidth-1:0] seq_q;
  logic                       head_leaves;
  logic                       head_loads;
  logic                       token_valid;
  logic                       token_ready;
  logic                       middle_push;
  logic                       middle_ready;

  assign token_valid = head_valid_q && head_token_q;
  assign middle_push = head_valid_q && !head_token_q && middle_ready;
  assign head_leaves = (token_valid && token_ready) || middle_push;
  assign head_loads  = new_i && (!head_valid_q || head_leaves);

  logic first_seen_q;
  logic second_seen_q;
  logic marks_first;
  logic marks_second;

  assign marks_first  = head_loads && mark_i && !first_seen_q;
  assign marks_second = head_loads && mark_i && first_seen_q && !second_seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      head_token_q <= 1'b0;
      seq_q        <= '0;
    end else begin
      if (head_leaves) begin
        head_valid_q <= 1'b0;
      end
      if (head_loads) begin
        head_valid_q <= 1'b1;
        head_token_q <= token_i;
        seq_q        <= seq_q + 1'b1;
      end
    end
  end

  // the descriptor checks and the load give codes 1 to 7
  ppl_err_e token_error;

  assign token_error = (error_i >= 4'(ErrSize) && error_i <= 4'(ErrLoad)) ? ppl_err_e'(error_i) :
      ErrLoad;

  always_ff @(posedge clk_i) begin
    if (head_loads) begin
      head_q.seq        <= seq_q;
      head_q.desc_index <= marks_first ? FirstMark : (marks_second ? SecondMark : '0);
      head_q.tag        <= tag_i;
      head_q.error      <= token_i ? token_error : ErrNone;
      head_q.exponent   <= exponent_i;
      head_q.peak       <= peak_i;
      head_q.sat_count  <= sat_count_i;
    end
  end

  // compute and drain, in order, with drain write completions that may run ahead of results
  logic                                      middle_valid;
  logic          [$clog2(MiddleDepth+1)-1:0] middle_count;
  logic                                      middle_hold_q;
  ppl_result_t                               middle_head;
  logic                                      result_valid;
  logic                                      result_ready;
  logic          [                      3:0] undrained_q;
  logic                                      drain_done_valid;
  ppl_dma_done_t                             drain_done;

  ppl_fifo #(
      .T    (ppl_result_t),
      .Depth(MiddleDepth)
  ) u_middle (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(middle_push),
      .ready_o(middle_ready),
      .data_i (head_q),
      .valid_o(middle_valid),
      .ready_i(result_valid && result_ready),
      .data_o (middle_head),
      .count_o(middle_count)
  );

  assign result_valid = middle_valid && (middle_hold_q || result_go_i);
  assign drain_done_valid = drain_done_go_i && (undrained_q != '0);
  assign drain_done.error = drain_error_i;
  assign drain_done.tag = '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      middle_hold_q <= 1'b0;
      undrained_q   <= '0;
    end else begin
      middle_hold_q <= result_valid && !result_ready;
      undrained_q   <= undrained_q + 4'(middle_push) - 4'(drain_done_valid);
    end
  end

  // design under test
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
  logic           [      SeqWidth-1:0] owed_seq;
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
      .token_i           (head_q),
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

  // write channel, software and the checks of every record
  logic     record_valid;
  ppl_cpl_t record;
  index_t   record_number;
  index_t   done_number;
  logic     quiet;

  assign quiet = !head_valid_q && !middle_valid && (undrained_q == '0);

  ppl_formal_order_records #(
      .BusLatency     (BusLatency),
      .SoftwareLatency(SoftwareLatency),
      .FixedLog2      (RingChecks ? 0 : 1),
      .Checks         (RingChecks)
  ) u_records (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .bounded_i      (1'b1),
      .req_ready_i    (req_ready_i),
      .data_ready_i   (data_ready_i),
      .done_go_i      (done_go_i),
      .done_error_i   (done_error_i),
      .free_one_i     (free_one_i),
      .free_all_i     (free_all_i),
      .clear_i        (clear_i),
      .log2_i         (log2_i),
      .base_i         (base_i),
      .quiet_i        (quiet),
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
      .ring_full_o    ()
  );

  // checks on the marked jobs
  logic              first_token_q;
  ppl_result_t       first_job_q;
  logic              first_drain_error_q;
  logic        [1:0] first_records_q;
  logic        [1:0] second_records_q;
  logic              first_taken_q;
  logic        [1:0] earlier_results_q;
  logic        [3:0] owed_drains_q;
  index_t            records_before_q;
  logic              first_written_q;
  logic              first_done_q;
  logic              token_taken;
  logic              result_taken;
  logic              first_record;
  logic              second_record;
  logic              drain_for_first;

  assign token_taken = token_valid && token_ready;
  assign result_taken = result_valid && result_ready;
  assign first_record = record_valid && record.desc_index == FirstMark;
  assign second_record = record_valid && record.desc_index == SecondMark;
  assign drain_for_first = drain_done_valid && first_seen_q && !first_token_q &&
      owed_drains_q == 4'd1;

  always_ff @(posedge clk_i) begin
    if (marks_first) begin
      first_job_q.tag       <= tag_i;
      first_job_q.error     <= token_i ? token_error : ErrNone;
      first_job_q.exponent  <= exponent_i;
      first_job_q.peak      <= peak_i;
      first_job_q.sat_count <= sat_count_i;
    end
  end

  // results and drain completions that the first job waits for, and its own write response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_seen_q        <= 1'b0;
      second_seen_q       <= 1'b0;
      first_token_q       <= 1'b0;
      first_drain_error_q <= 1'b0;
      first_records_q     <= '0;
      second_records_q    <= '0;
      first_taken_q       <= 1'b0;
      earlier_results_q   <= '0;
      owed_drains_q       <= '0;
      records_before_q    <= '0;
      first_written_q     <= 1'b0;
      first_done_q        <= 1'b0;
    end else begin
      if (marks_first) begin
        first_seen_q <= 1'b1;
        first_token_q <= token_i;
        earlier_results_q <= 2'(middle_count) + 2'(middle_push) - 2'(result_taken);
        owed_drains_q <= 4'(undrained_q) + 4'(middle_push) + 4'(!token_i) - 4'(drain_done_valid);
      end else begin
        if (result_taken && earlier_results_q != '0) begin
          earlier_results_q <= earlier_results_q - 1'b1;
        end
        if (drain_done_valid && owed_drains_q != '0) begin
          owed_drains_q <= owed_drains_q - 1'b1;
        end
      end
      if (marks_second) begin
        second_seen_q <= 1'b1;
      end
      if (drain_for_first) begin
        first_drain_error_q <= drain_error_i;
      end
      if ((token_taken && head_q.desc_index == FirstMark) ||
          (result_taken && middle_head.desc_index == FirstMark)) begin
        first_taken_q <= 1'b1;
      end
      if (first_record && first_records_q != '1) begin
        first_records_q <= first_records_q + 1'b1;
      end
      if (second_record && second_records_q != '1) begin
        second_records_q <= second_records_q + 1'b1;
      end
      if (first_record) begin
        first_written_q  <= 1'b1;
        records_before_q <= index_t'(record_number - done_number) - index_t'(done_valid);
      end else if (done_valid && first_written_q && records_before_q != '0) begin
        records_before_q <= records_before_q - 1'b1;
      end
      if (done_valid && first_written_q && records_before_q == '0) begin
        first_done_q <= 1'b1;
      end
    end
  end

  // the first job's record once, before the second's, with the first job's fields
  logic     order_ok;
  logic     content_ok;
  ppl_err_e expected_error;

  assign order_ok = (!first_record || (first_seen_q && first_records_q == '0 &&
      second_records_q == '0)) && (!second_record || (second_seen_q && first_records_q == 2'd1 &&
      second_records_q == '0));
  assign expected_error = first_token_q ? first_job_q.error :
      (first_drain_error_q ? ErrDrain : ErrNone);

  always_comb begin
    content_ok = 1'b1;
    if (first_record) begin
      content_ok = record.tag == first_job_q.tag && record.error == expected_error;
      if (first_token_q) begin
        content_ok = content_ok && record.exponent == '0 && record.peak == '0 &&
            record.sat_count == '0;
      end else begin
        content_ok = content_ok && record.exponent == first_job_q.exponent &&
            record.peak == first_job_q.peak && record.sat_count == first_job_q.sat_count;
      end
    end
  end

  // Progress counts from the cycle in which the completion stage holds the first job and
  // every job before it, with their drain completions, until the first record's response.
  logic                 first_ready;
  logic [WaitWidth-1:0] wait_q;
  logic                 progress_ok;

  assign first_ready = first_taken_q && earlier_results_q == '0 && owed_drains_q == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_q <= '0;
    end else if (first_ready && !first_done_q && wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  assign progress_ok = 32'(wait_q) <= RecordBound;

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
  end

  always_comb begin
    if (rst_ni && OrderChecks) begin
      assert (order_ok);
      assert (content_ok);
    end
    if (rst_ni && ProgressChecks) begin
      assert (progress_ok);
    end
  end
`else
  int failures = 0;
  int pairs_checked = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && second_record) begin
      pairs_checked <= pairs_checked + 1;
    end
  end

  a_first_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      first_record |-> first_seen_q && first_records_q == '0)
  else failures++;

  a_second_after_first :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      second_record |-> second_seen_q && first_records_q == 2'd1 && second_records_q == '0)
  else failures++;

  a_pair_order :
  assert property (@(posedge clk_i) disable iff (!rst_ni) order_ok)
  else failures++;

  a_first_content :
  assert property (@(posedge clk_i) disable iff (!rst_ni) first_record |-> content_ok)
  else failures++;

  a_record_in_time :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      ProgressChecks && first_ready && !first_done_q |-> ##[0:RecordBound] first_done_q)
  else failures++;

  a_record_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !ProgressChecks || progress_ok)
  else failures++;
`endif

endmodule
