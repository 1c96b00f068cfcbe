module ppl_buffer_pool_bank
  import ppl_pkg::*;
#(
    parameter int unsigned NumPorts = 4,
    parameter logic [NumPorts-1:0] WritePorts = '0,
    parameter int unsigned Depth = BankDepth,
    localparam int unsigned BankAddrWidth = $clog2(Depth)
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    // position of this bank in the pool, tied off by the parent
    input  logic      [BufferWidth-1:0] buffer_i,
    input  logic      [  BankWidth-1:0] bank_i,
    input  ppl_port_t [   NumPorts-1:0] ports_i,
    output ppl_word_t                   rdata_o
);

  localparam int unsigned SelWidth = NumPorts * NumLanes;
  logic      [     SelWidth-1:0] hit;
  logic                          req;
  logic                          we;
  logic      [BankAddrWidth-1:0] addr;
  ppl_word_t                     wdata;

  always_comb begin
    for (int p = 0; p < NumPorts; p++) begin
      for (int l = 0; l < NumLanes; l++) begin
        hit[p*NumLanes+l] = ports_i[p].lanes[l].valid && (ports_i[p].buffer == buffer_i) &&
            (ports_i[p].lanes[l].bank == bank_i);
      end
    end
  end

  // one-hot and-or mux, at most one lane hits a bank
  always_comb begin
    req   = |hit;
    we    = 1'b0;
    addr  = '0;
    wdata = '0;
    for (int p = 0; p < NumPorts; p++) begin
      for (int l = 0; l < NumLanes; l++) begin
        addr = addr |
            ({BankAddrWidth{hit[p*NumLanes+l]}} & ports_i[p].lanes[l].offset[BankAddrWidth-1:0]);
        if (WritePorts[p]) begin
          we    = we | hit[p*NumLanes+l];
          wdata = wdata | ({$bits(ppl_word_t) {hit[p*NumLanes+l]}} & ports_i[p].lanes[l].data);
        end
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

endmodule
