module ppl_formal_order_records
  import ppl_pkg::*;
#(
    // zero leaves the write channel and software free, otherwise both answer within this many cycles
    parameter int unsigned BusLatency = 0,
    parameter int unsigned SoftwareLatency = 0,
    // a nonzero ring size exponent is kept from reset and the ring is never resized
    parameter int unsigned FixedLog2 = 0,
    parameter bit Checks = 1
) (
    input logic clk_i,
    input logic rst_ni,
    // the latency limits apply only while this is high
    input logic bounded_i,

    // free choices of the bus and of software
    input logic                     req_ready_i,
    input logic                     data_ready_i,
    input logic                     done_go_i,
    input logic                     done_error_i,
    input logic                     free_one_i,
    input logic                     free_all_i,
    input logic                     clear_i,
    input logic [RingLog2Width-1:0] log2_i,
    input logic [    AddrWidth-1:0] base_i,
    // the rest of the slice holds no job, so the ring may be resized
    input logic                     quiet_i,

    // record writes of the completion stage
    input  logic           wr_req_valid_i,
    output logic           wr_req_ready_o,
    input  ppl_dma_req_t   wr_req_i,
    input  logic           wr_data_valid_i,
    output logic           wr_data_ready_o,
    input  ppl_dma_wdata_t wr_data_i,
    output logic           done_valid_o,
    output ppl_dma_done_t  done_o,

    input logic [RingIndexWidth-1:0] cring_prod_i,
    input logic [      SeqWidth-1:0] owed_seq_i,
    input logic                      busy_i,

    output ppl_regs_cfg_t cfg_o,

    // every record and every write response, numbered from reset
    output logic                          record_valid_o,
    output ppl_cpl_t                      record_o,
    output logic     [RingIndexWidth-1:0] record_number_o,
    output logic     [RingIndexWidth-1:0] done_number_o,
    output logic                          ring_full_o
);

  localparam int unsigned WaitWidth = 6;
  // a wait counter at these values forces the answer in the same cycle
  localparam int unsigned BusLimit = BusLatency > 0 ? BusLatency - 1 : 0;
  localparam int unsigned SoftwareLimit = SoftwareLatency > 0 ? SoftwareLatency - 1 : 0;

  typedef logic [RingIndexWidth-1:0] index_t;

  index_t                     requests_q;
  index_t                     records_q;
  index_t                     dones_q;
  index_t                     ring_requests_q;
  index_t                     ring_records_q;
  index_t                     ring_dones_q;
  index_t                     cons_q;
  logic   [RingLog2Width-1:0] log2_q;
  logic   [    AddrWidth-1:0] base_q;
  logic                       clear_q;
  logic   [    WaitWidth-1:0] req_wait_q;
  logic   [    WaitWidth-1:0] data_wait_q;
  logic   [    WaitWidth-1:0] done_wait_q;
  logic   [    WaitWidth-1:0] cons_wait_q;

  logic                       bounded;
  logic                       req_take;
  logic                       data_take;
  logic                       owed;
  logic                       clear;
  logic                       idle;
  index_t                     ring_mask;

  // bus
  assign bounded = BusLatency != 0 && bounded_i;
  assign wr_req_ready_o = req_ready_i || (bounded && 32'(req_wait_q) >= BusLimit);
  assign wr_data_ready_o = data_ready_i || (bounded && 32'(data_wait_q) >= BusLimit);
  assign req_take = wr_req_valid_i && wr_req_ready_o;
  assign data_take = wr_data_valid_i && wr_data_ready_o;

  // a write response needs both the request and the data of its record
  assign owed = (requests_q != dones_q) && (records_q != dones_q);
  assign done_valid_o = owed && (done_go_i || (bounded && 32'(done_wait_q) >= BusLimit));
  assign done_o.error = done_error_i;
  assign done_o.tag = '0;

  // software and ring configuration
  assign idle = !busy_i && !wr_req_valid_i && !wr_data_valid_i && (requests_q == dones_q) &&
      (records_q == dones_q);
  assign clear = clear_i && quiet_i && idle && !clear_q && FixedLog2 == 0;
  assign ring_mask = ~({RingIndexWidth{1'b1}} << log2_q);

  always_comb begin
    cfg_o = '0;
    cfg_o.cring_base = base_q;
    cfg_o.cring_log2 = log2_q;
    cfg_o.cring_cons = cons_q;
    cfg_o.cring_clear = clear_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requests_q      <= '0;
      records_q       <= '0;
      dones_q         <= '0;
      ring_requests_q <= '0;
      ring_records_q  <= '0;
      ring_dones_q    <= '0;
      cons_q          <= '0;
      log2_q          <= RingLog2Width'(FixedLog2 != 0 ? FixedLog2 : 4);
      base_q          <= '0;
      clear_q         <= 1'b0;
      req_wait_q      <= '0;
      data_wait_q     <= '0;
      done_wait_q     <= '0;
      cons_wait_q     <= '0;
    end else begin
      requests_q <= requests_q + index_t'(req_take);
      records_q  <= records_q + index_t'(data_take);
      dones_q    <= dones_q + index_t'(done_valid_o);
      ring_requests_q <= ring_requests_q + index_t'(req_take);
      ring_records_q <= ring_records_q + index_t'(data_take);
      ring_dones_q <= ring_dones_q + index_t'(done_valid_o);

      req_wait_q <= (wr_req_valid_i && !wr_req_ready_o) ? req_wait_q + 1'b1 : '0;
      data_wait_q <= (wr_data_valid_i && !wr_data_ready_o) ? data_wait_q + 1'b1 : '0;
      done_wait_q <= (owed && !done_valid_o) ? done_wait_q + 1'b1 : '0;

      // software frees one record or every written one
      if (clear_q) begin
        cons_q <= '0;
      end else if (free_all_i || (bounded && 32'(cons_wait_q) >= SoftwareLimit)) begin
        cons_q <= cring_prod_i;
      end else if (free_one_i && cons_q != cring_prod_i) begin
        cons_q <= cons_q + 1'b1;
      end
      cons_wait_q <= (cons_q != cring_prod_i && !free_all_i) ? cons_wait_q + 1'b1 : '0;

      // a write to CRING_SIZE clears the ring in the next cycle, as the register block does
      clear_q <= clear;
      if (clear) begin
        log2_q <= (log2_i >= RingLog2Width'(1) && log2_i <= RingLog2Width'(MaxLog2N)) ? log2_i :
            RingLog2Width'(1);
        base_q <= {base_i[AddrWidth-1:4], 4'b0};
        cons_q <= '0;
      end
      if (clear_q) begin
        ring_requests_q <= '0;
        ring_records_q  <= '0;
        ring_dones_q    <= '0;
      end
    end
  end

  assign record_valid_o = data_take;
  assign record_o = ppl_cpl_t'(wr_data_i.data);
  assign record_number_o = records_q;
  assign done_number_o = dones_q;
  assign ring_full_o = index_t'(ring_requests_q + index_t'(wr_req_valid_i) - cons_q) > ring_mask;

  // record c to slot c mod 2^LOG2 with phase NOT bit LOG2 of c, never into a full ring
  logic address_ok;
  logic record_ok;
  logic room_ok;
  logic prod_ok;
  logic owed_ok;

  assign address_ok = !wr_req_valid_i || (wr_req_i.beats == DmaBeatsWidth'(1) &&
      wr_req_i.addr == base_q + (AddrWidth'(ring_requests_q & ring_mask) << 4));
  assign record_ok = !wr_data_valid_i || (wr_data_i.last && wr_data_i.strb == '1 &&
      record_o.phase == !ring_records_q[log2_q] && record_o.reserved_phase == '0 &&
      record_o.reserved0 == '0 && record_o.reserved1 == '0 && record_o.reserved3 == '0);
  assign room_ok = (!wr_req_valid_i || index_t'(ring_requests_q - cons_q) <= ring_mask) &&
      (!wr_data_valid_i || index_t'(ring_records_q - cons_q) <= ring_mask);
  assign prod_ok = cring_prod_i == ring_dones_q;
  assign owed_ok = owed_seq_i == SeqWidth'(dones_q);

`ifdef FORMAL
  always_comb begin
    if (rst_ni && Checks) begin
      assert (address_ok);
      assert (record_ok);
      assert (room_ok);
      assert (prod_ok);
      assert (owed_ok);
    end
  end
`else
  int failures = 0;

  a_record_address :
  assert property (@(posedge clk_i) disable iff (!rst_ni) address_ok)
  else failures++;

  a_record_layout :
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_ok)
  else failures++;

  a_ring_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) room_ok)
  else failures++;

  a_prod_counts_responses :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_valid_o && !clear_q |=> cring_prod_i == $past(
      cring_prod_i
  ) + 1'b1)
  else failures++;

  a_prod_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) prod_ok)
  else failures++;

  a_owed_seq :
  assert property (@(posedge clk_i) disable iff (!rst_ni) owed_ok)
  else failures++;
`endif

endmodule
