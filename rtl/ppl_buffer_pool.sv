module ppl_buffer_pool
  import ppl_pkg::*;
#(
    // nothing in the configuration sizes the pool
    /* verilator lint_off UNUSEDPARAM */
    parameter ppl_cfg_t Cfg = DefaultCfg,
    /* verilator lint_on UNUSEDPARAM */
    // words per bank, below BankDepth only for a reduced layout of the pool
    parameter int unsigned Depth = BankDepth
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // allocation
    input  logic                   load_claim_valid_i,
    output logic                   load_claim_ready_o,
    output logic [BufferWidth-1:0] load_claim_buffer_o,
    input  logic                   dst_claim_valid_i,
    output logic                   dst_claim_ready_o,
    output logic [BufferWidth-1:0] dst_claim_buffer_o,
    input  logic                   head_has_dst_i,
    input  logic                   load_release_valid_i,
    input  logic [BufferWidth-1:0] load_release_buffer_i,
    input  logic                   drain_release_valid_i,
    input  logic [BufferWidth-1:0] drain_release_buffer_i,
    output logic [ NumBuffers-1:0] free_o,

    // lane ports
    input  ppl_port_t  load_write_i,
    input  ppl_port_t  compute_read_i,
    output ppl_rdata_t compute_rdata_o,
    input  ppl_port_t  compute_write_i,
    input  ppl_port_t  drain_read_i,
    output ppl_rdata_t drain_rdata_o
);

  localparam int unsigned NumPorts = 4;
  localparam int unsigned NumReadPorts = 2;
  localparam int unsigned CountWidth = $clog2(NumBuffers + 1);

  // port order on the crossbar
  localparam int unsigned PortLoadWrite = 0;
  localparam int unsigned PortComputeRead = 1;
  localparam int unsigned PortComputeWrite = 2;
  localparam int unsigned PortDrainRead = 3;
  localparam logic [NumPorts-1:0] WritePorts = NumPorts'((1 << PortLoadWrite) |
                                                         (1 << PortComputeWrite));

  // the load and drain present lane k to bank k, the compute ports any order
  localparam logic [NumPorts-1:0] BankOrderPorts = NumPorts'((1 << PortLoadWrite) |
                                                             (1 << PortDrainRead));

  ppl_port_t [  NumPorts-1:0]                                   ports;
  ppl_lane_t [  NumPorts-1:0][   NumBanks-1:0]                  bank_lanes;
  logic      [  NumPorts-1:0][   NumBanks-1:0]                  bank_valid_q;
  logic      [  NumPorts-1:0][   NumBanks-1:0][OffsetWidth-1:0] bank_offset_q;
  ppl_word_t [  NumPorts-1:0][   NumBanks-1:0]                  bank_data_q;
  ppl_lane_t [  NumPorts-1:0][   NumBanks-1:0]                  bank_lanes_q;
  logic      [  NumPorts-1:0][BufferWidth-1:0]                  buffer_q;
  logic      [  NumPorts-1:0]                                   port_active;
  logic      [  NumLanes-1:0]                                   compute_lane_valid_q;
  logic      [  NumLanes-1:0][  BankWidth-1:0]                  compute_lane_bank_q;

  // free list
  logic      [NumBuffers-1:0]                                   free_q;
  logic      [NumBuffers-1:0]                                   free_after_dst;
  logic      [NumBuffers-1:0]                                   claimed;
  logic      [NumBuffers-1:0]                                   released;
  logic      [CountWidth-1:0]                                   free_count;
  logic      [CountWidth-1:0]                                   free_after_dst_count;
  logic                                                         dst_grant;
  logic                                                         load_grant;

  always_comb begin
    free_count = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      free_count = free_count + CountWidth'(free_q[b]);
    end
  end

  // destination claims take the lowest free buffer, load claims the highest
  always_comb begin
    dst_claim_buffer_o = '0;
    for (int b = NumBuffers - 1; b >= 0; b--) begin
      if (free_q[b]) begin
        dst_claim_buffer_o = BufferWidth'(b);
      end
    end
  end

  always_comb begin
    load_claim_buffer_o = '0;
    for (int b = 0; b < NumBuffers; b++) begin
      if (free_q[b]) begin
        load_claim_buffer_o = BufferWidth'(b);
      end
    end
  end

  assign dst_claim_ready_o = |free_q;
  assign dst_grant = dst_claim_valid_i && dst_claim_ready_o;

  always_comb begin
    free_after_dst = free_q;
    if (dst_grant) begin
      free_after_dst[dst_claim_buffer_o] = 1'b0;
    end
  end

  assign free_after_dst_count = free_count - CountWidth'(dst_grant);

  assign load_claim_ready_o = (free_after_dst_count >= CountWidth'(2)) ||
      ((free_after_dst_count != '0) && head_has_dst_i);
  assign load_grant = load_claim_valid_i && load_claim_ready_o;

  always_comb begin
    claimed  = free_q & ~free_after_dst;
    released = '0;
    if (load_grant) begin
      claimed[load_claim_buffer_o] = 1'b1;
    end
    if (load_release_valid_i) begin
      released[load_release_buffer_i] = 1'b1;
    end
    if (drain_release_valid_i) begin
      released[drain_release_buffer_i] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= '1;
    end else begin
      free_q <= (free_q & ~claimed) | released;
    end
  end

  assign free_o = free_q;

  // crossbar inputs
  assign ports[PortLoadWrite]    = load_write_i;
  assign ports[PortComputeRead]  = compute_read_i;
  assign ports[PortComputeWrite] = compute_write_i;
  assign ports[PortDrainRead]    = drain_read_i;

  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    // lanes into bank order
    if (BankOrderPorts[p]) begin : g_in_order
      assign bank_lanes[p] = ports[p].lanes;
    end else begin : g_permute
      always_comb begin
        for (int k = 0; k < NumBanks; k++) begin
          bank_lanes[p][k] = '0;
          for (int l = 0; l < NumLanes; l++) begin
            if (ports[p].lanes[l].valid && ports[p].lanes[l].bank == BankWidth'(k)) begin
              bank_lanes[p][k] = bank_lanes[p][k] | ports[p].lanes[l];
            end
          end
        end
      end
    end

    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          bank_valid_q[p][k]  <= 1'b0;
          bank_offset_q[p][k] <= '0;
        end else begin
          bank_valid_q[p][k] <= bank_lanes[p][k].valid;
          if (bank_lanes[p][k].valid) begin
            bank_offset_q[p][k] <= bank_lanes[p][k].offset;
          end
        end
      end

      if (WritePorts[p]) begin : g_write
        always_ff @(posedge clk_i) begin
          if (bank_lanes[p][k].valid) begin
            bank_data_q[p][k] <= bank_lanes[p][k].data;
          end
        end
      end else begin : g_read
        assign bank_data_q[p][k] = '0;
      end

      assign bank_lanes_q[p][k] = '{
              valid: bank_valid_q[p][k],
              bank: BankWidth'(k),
              offset: bank_offset_q[p][k],
              data: bank_data_q[p][k]
          };
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_q[p] <= '0;
      end else begin
        buffer_q[p] <= ports[p].buffer;
      end
    end

    always_comb begin
      port_active[p] = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        port_active[p] = port_active[p] | ports[p].lanes[l].valid;
      end
    end
  end

  // compute read lanes, kept in lane order for the read return
  for (genvar l = 0; l < NumLanes; l++) begin : g_compute_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        compute_lane_valid_q[l] <= 1'b0;
        compute_lane_bank_q[l]  <= '0;
      end else begin
        compute_lane_valid_q[l] <= compute_read_i.lanes[l].valid;
        if (compute_read_i.lanes[l].valid) begin
          compute_lane_bank_q[l] <= compute_read_i.lanes[l].bank;
        end
      end
    end
  end

  // banks
  ppl_word_t [NumBuffers-1:0][NumBanks-1:0] bank_rdata;
  ppl_lane_t [  NumBanks-1:0][NumPorts-1:0] bank_column;

  // bank k of every buffer sees only the ports' bank-k requests
  for (genvar k = 0; k < NumBanks; k++) begin : g_column
    for (genvar p = 0; p < NumPorts; p++) begin : g_port
      assign bank_column[k][p] = bank_lanes_q[p][k];
    end
  end

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      ppl_buffer_pool_bank #(
          .NumPorts  (NumPorts),
          .WritePorts(WritePorts),
          .Depth     (Depth)
      ) u_bank (
          .clk_i        (clk_i),
          .rst_ni       (rst_ni),
          .buffer_i     (BufferWidth'(b)),
          .port_buffer_i(buffer_q),
          .lanes_i      (bank_column[k]),
          .rdata_o      (bank_rdata[b][k])
      );
    end
  end

  // read return, one stage behind the banks
  localparam int unsigned ReadPortIndex[NumReadPorts] = '{PortComputeRead, PortDrainRead};
  localparam int unsigned ReadCompute = 0;
  localparam int unsigned ReadDrain = 1;

  logic      [NumReadPorts-1:0][BufferWidth-1:0] read_buffer_q;
  logic      [NumReadPorts-1:0][   NumLanes-1:0] read_valid_q;
  logic      [    NumLanes-1:0][  BankWidth-1:0] read_bank_q;
  ppl_word_t [NumReadPorts-1:0][   NumBanks-1:0] read_bank_word;
  logic      [NumReadPorts-1:0][   NumLanes-1:0] rdata_valid_q;
  ppl_word_t [NumReadPorts-1:0][   NumLanes-1:0] rdata_word_q;

  for (genvar l = 0; l < NumLanes; l++) begin : g_read_lane
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_valid_q[ReadCompute][l]  <= 1'b0;
        read_valid_q[ReadDrain][l]    <= 1'b0;
        rdata_valid_q[ReadCompute][l] <= 1'b0;
        rdata_valid_q[ReadDrain][l]   <= 1'b0;
        read_bank_q[l]                <= '0;
      end else begin
        read_valid_q[ReadCompute][l]  <= compute_lane_valid_q[l];
        read_valid_q[ReadDrain][l]    <= bank_valid_q[PortDrainRead][l];
        rdata_valid_q[ReadCompute][l] <= read_valid_q[ReadCompute][l];
        rdata_valid_q[ReadDrain][l]   <= read_valid_q[ReadDrain][l];
        read_bank_q[l]                <= compute_lane_bank_q[l];
      end
    end

    // the drain's lanes are in bank order, so only the compute read selects a bank
    always_ff @(posedge clk_i) begin
      if (read_valid_q[ReadCompute][l]) begin
        rdata_word_q[ReadCompute][l] <= read_bank_word[ReadCompute][read_bank_q[l]];
      end
      if (read_valid_q[ReadDrain][l]) begin
        rdata_word_q[ReadDrain][l] <= read_bank_word[ReadDrain][l];
      end
    end
  end

  for (genvar r = 0; r < NumReadPorts; r++) begin : g_read
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        read_buffer_q[r] <= '0;
      end else begin
        read_buffer_q[r] <= buffer_q[ReadPortIndex[r]];
      end
    end

    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      assign read_bank_word[r][k] = bank_rdata[read_buffer_q[r]][k];
    end
  end

  assign compute_rdata_o = '{valid: rdata_valid_q[ReadCompute], data: rdata_word_q[ReadCompute]};
  assign drain_rdata_o   = '{valid: rdata_valid_q[ReadDrain], data: rdata_word_q[ReadDrain]};

`ifndef SYNTHESIS
  // ownership of the lane ports
  for (genvar p = 0; p < NumPorts; p++) begin : g_check_port
    for (genvar q = p + 1; q < NumPorts; q++) begin : g_other
      a_buffer_exclusive :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
          port_active[p] && port_active[q] |-> ports[p].buffer != ports[q].buffer);
    end

    a_port_owns_buffer :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        port_active[p] |-> !free_q[ports[p].buffer]);

    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      for (genvar m = l + 1; m < NumLanes; m++) begin : g_other
        a_lane_banks_distinct :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ports[p].lanes[l].valid && ports[p].lanes[m].valid |->
            ports[p].lanes[l].bank != ports[p].lanes[m].bank);
      end

      if (BankOrderPorts[p]) begin : g_in_order
        a_lane_in_bank_order :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ports[p].lanes[l].valid |-> ports[p].lanes[l].bank == BankWidth'(l));
      end

      // a reduced pool ignores the high offset bits
      if (Depth < 2 ** OffsetWidth) begin : g_reduced
        a_offset_in_depth :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ports[p].lanes[l].valid |-> ports[p].lanes[l].offset < OffsetWidth'(Depth));
      end
    end
  end

  // the permutation keeps every lane
  for (genvar p = 0; p < NumPorts; p++) begin : g_check_permute
    logic [NumLanes-1:0] lane_valid;
    logic [NumBanks-1:0] bank_valid;

    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      assign lane_valid[l] = ports[p].lanes[l].valid;
    end

    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      assign bank_valid[k] = bank_lanes[p][k].valid;
    end

    a_permute_keeps_lanes :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        lane_valid
    ) == $countones(
        bank_valid
    ));
  end

  // read latency
  for (genvar l = 0; l < NumLanes; l++) begin : g_check_latency
    a_compute_read_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        compute_read_i.lanes[l].valid |-> ##PoolReadLatency compute_rdata_o.valid[l]);
    a_drain_read_latency :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        drain_read_i.lanes[l].valid |-> ##PoolReadLatency drain_rdata_o.valid[l]);
  end

  // claims and releases
  a_load_claim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_claim_valid_i && !load_claim_ready_o |=> load_claim_valid_i);
  a_dst_claim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dst_claim_valid_i && !dst_claim_ready_o |=> dst_claim_valid_i);
  a_load_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_grant |-> free_q[load_claim_buffer_o]);
  a_dst_claim_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_grant |-> free_q[dst_claim_buffer_o]);
  a_claims_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_grant && dst_grant |-> load_claim_buffer_o != dst_claim_buffer_o);
  a_load_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_release_valid_i |-> !free_q[load_release_buffer_i]);
  a_drain_release_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      drain_release_valid_i |-> !free_q[drain_release_buffer_i]);
  a_releases_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      load_release_valid_i && drain_release_valid_i |->
      load_release_buffer_i != drain_release_buffer_i);
`endif

endmodule
