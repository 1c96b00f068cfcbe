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

  ppl_port_t [  NumPorts-1:0]                                   ports;
  ppl_port_t [  NumPorts-1:0]                                   ports_q;
  logic      [  NumPorts-1:0][   NumLanes-1:0]                  lane_valid_q;
  logic      [  NumPorts-1:0][   NumLanes-1:0][  BankWidth-1:0] lane_bank_q;
  logic      [  NumPorts-1:0][   NumLanes-1:0][OffsetWidth-1:0] lane_offset_q;
  ppl_word_t [  NumPorts-1:0][   NumLanes-1:0]                  lane_data_q;
  logic      [  NumPorts-1:0][BufferWidth-1:0]                  buffer_q;
  logic      [  NumPorts-1:0]                                   port_active;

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
    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          lane_valid_q[p][l]  <= 1'b0;
          lane_bank_q[p][l]   <= '0;
          lane_offset_q[p][l] <= '0;
        end else begin
          lane_valid_q[p][l] <= ports[p].lanes[l].valid;
          if (ports[p].lanes[l].valid) begin
            lane_bank_q[p][l]   <= ports[p].lanes[l].bank;
            lane_offset_q[p][l] <= ports[p].lanes[l].offset;
          end
        end
      end

      always_ff @(posedge clk_i) begin
        if (ports[p].lanes[l].valid) begin
          lane_data_q[p][l] <= WritePorts[p] ? ports[p].lanes[l].data : '0;
        end
      end

      assign ports_q[p].lanes[l] = '{
              valid: lane_valid_q[p][l],
              bank: lane_bank_q[p][l],
              offset: lane_offset_q[p][l],
              data: lane_data_q[p][l]
          };
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        buffer_q[p] <= '0;
      end else begin
        buffer_q[p] <= ports[p].buffer;
      end
    end

    assign ports_q[p].buffer = buffer_q[p];

    always_comb begin
      port_active[p] = 1'b0;
      for (int l = 0; l < NumLanes; l++) begin
        port_active[p] = port_active[p] | ports[p].lanes[l].valid;
      end
    end
  end

  // banks
  ppl_word_t [NumBuffers-1:0][NumBanks-1:0] bank_rdata;

  for (genvar b = 0; b < NumBuffers; b++) begin : g_buffer
    for (genvar k = 0; k < NumBanks; k++) begin : g_bank
      ppl_buffer_pool_bank #(
          .NumPorts  (NumPorts),
          .WritePorts(WritePorts),
          .Depth     (Depth)
      ) u_bank (
          .clk_i   (clk_i),
          .rst_ni  (rst_ni),
          .buffer_i(BufferWidth'(b)),
          .bank_i  (BankWidth'(k)),
          .ports_i(ports_q),
          .rdata_o(bank_rdata[b][k])
      );
    end
  end

  // read return, one stage behind the banks
  localparam int unsigned ReadPortIndex[NumReadPorts] = '{PortComputeRead, PortDrainRead};

  logic      [NumReadPorts-1:0][BufferWidth-1:0]                read_buffer_q;
  logic      [NumReadPorts-1:0][   NumLanes-1:0]                read_valid_q;
  logic      [NumReadPorts-1:0][   NumLanes-1:0][BankWidth-1:0] read_bank_q;
  ppl_word_t [NumReadPorts-1:0][   NumBanks-1:0]                read_bank_word;
  logic      [NumReadPorts-1:0][   NumLanes-1:0]                rdata_valid_q;
  ppl_word_t [NumReadPorts-1:0][   NumLanes-1:0]                rdata_word_q;

  for (genvar r = 0; r < NumReadPorts; r++) begin : g_read
    for (genvar l = 0; l < NumLanes; l++) begin : g_lane
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          read_valid_q[r][l]  <= 1'b0;
          rdata_valid_q[r][l] <= 1'b0;
          read_bank_q[r][l]   <= '0;
        end else begin
          read_valid_q[r][l]  <= lane_valid_q[ReadPortIndex[r]][l];
          rdata_valid_q[r][l] <= read_valid_q[r][l];
          read_bank_q[r][l]   <= lane_bank_q[ReadPortIndex[r]][l];
        end
      end

      always_ff @(posedge clk_i) begin
        if (read_valid_q[r][l]) begin
          rdata_word_q[r][l] <= read_bank_word[r][read_bank_q[r][l]];
        end
      end
    end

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

  assign compute_rdata_o = '{valid: rdata_valid_q[0], data: rdata_word_q[0]};
  assign drain_rdata_o   = '{valid: rdata_valid_q[1], data: rdata_word_q[1]};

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

      // a reduced pool ignores the high offset bits
      if (Depth < 2 ** OffsetWidth) begin : g_reduced
        a_offset_in_depth :
        assert property (@(posedge clk_i) disable iff (!rst_ni)
            ports[p].lanes[l].valid |-> ports[p].lanes[l].offset < OffsetWidth'(Depth));
      end
    end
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
