module ppl_buffer_pool_bank
  import ppl_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter logic [NumPorts-1:0] WritePorts = '0,
    parameter int unsigned Depth = BankDepth,
    localparam int unsigned BankAddrWidth = $clog2(Depth)
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // position of this bank in the pool, tied off by the parent
    input  logic      [BufferWidth-1:0]                  buffer_i,
    input  logic      [   NumPorts-1:0][BufferWidth-1:0] port_buffer_i,
    // the bank field of each request names this bank, so only valid, offset and data are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_lane_t [   NumPorts-1:0]                  lanes_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ppl_word_t                                    rdata_o
);

  logic      [     NumPorts-1:0] hit;
  logic                          req;
  logic                          we;
  logic      [BankAddrWidth-1:0] addr;
  ppl_word_t                     wdata;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      hit[p] = lanes_i[p].valid && (port_buffer_i[p] == buffer_i);
    end
  end

  // one-hot and-or mux, at most one port owns the buffer
  always_comb begin
    req   = |hit;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    for (int p = 0; p < NumPorts; p++) begin
      addr = addr | ({BankAddrWidth{hit[p]}} & lanes_i[p].offset[BankAddrWidth-1:0]);
      if (WritePorts[p]) begin
        we    = we | hit[p];
        wdata = wdata | ({$bits(ppl_word_t) {hit[p]}} & lanes_i[p].data);
      end
    end
  end

  ppl_sram_sp #(
      .Depth(Depth),
      .Width($bits(ppl_word_t))
  ) u_sram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata_o)
  );

`ifndef SYNTHESIS
  a_one_port :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(hit));
`endif

endmodule
