module ppl_sram_sp #(
    parameter int unsigned Depth = 512,
    parameter int unsigned Width = 40,
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    // only the macro mapping has a register to reset
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                 rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                 req_i,
    input  logic                 we_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  if (Depth == 512 && Width == 40) begin : g_512x40

    // 512 x 40 is built from two fakeram7_256x32 stacked by depth for bits 31:0 and one
    // fakeram_512x8 for bits 39:32. No macro has a write mask, so every write covers the
    // whole word.
    localparam int unsigned LowWidth = 32;
    localparam int unsigned HighWidth = 8;
    localparam int unsigned LowAddrWidth = 8;

    logic [LowWidth-1:0] low_rdata[2];
    logic [HighWidth-1:0] high_rdata;
    logic half_q;

    for (genvar h = 0; h < 2; h++) begin : g_low
      fakeram7_256x32 u_low (
          .clk    (clk_i),
          .ce_in  (req_i && (addr_i[AddrWidth-1] == 1'(h))),
          .we_in  (we_i),
          .addr_in(addr_i[LowAddrWidth-1:0]),
          .wd_in  (wdata_i[LowWidth-1:0]),
          .rd_out (low_rdata[h])
      );
    end

    fakeram_512x8 u_high (
        .clk    (clk_i),
        .ce_in  (req_i),
        .we_in  (we_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i[Width-1:LowWidth]),
        .rd_out (high_rdata)
    );

    // read half select
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        half_q <= 1'b0;
      end else if (req_i && !we_i) begin
        half_q <= addr_i[AddrWidth-1];
      end
    end

    assign rdata_o = {high_rdata, low_rdata[half_q]};

  end else if (Depth == 64 && Width == 40) begin : g_64x40

    // two fakeram_64x20 side by side, bits 19:0 and 39:20
    localparam int unsigned SliceWidth = 20;

    for (genvar s = 0; s < 2; s++) begin : g_slice
      fakeram_64x20 u_slice (
          .clk    (clk_i),
          .ce_in  (req_i),
          .we_in  (we_i),
          .addr_in(addr_i),
          .wd_in  (wdata_i[s*SliceWidth+:SliceWidth]),
          .rd_out (rdata_o[s*SliceWidth+:SliceWidth])
      );
    end

  end else begin : g_bad_shape
    $error("ppl_sram_sp maps only 512 x 40 and 64 x 40 onto macros");
  end

`else

  logic [Width-1:0] mem_q[Depth];

  always_ff @(posedge clk_i) begin
    if (req_i) begin
      if (we_i) begin
        mem_q[addr_i] <= wdata_i;
      end else begin
        rdata_o <= mem_q[addr_i];
      end
    end
  end

`endif

endmodule
