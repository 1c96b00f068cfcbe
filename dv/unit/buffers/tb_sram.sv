`timescale 1ns / 1ps

module tb_sram #(
    parameter int Depth = 512,
    parameter int Width = 40
);

  localparam int AddrWidth = $clog2(Depth);
  localparam int Cycles = 20000;
  localparam int ReadsPlanned = Cycles / 2;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;
  logic req;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [Width-1:0] rdata;

  always #5 clk_i = ~clk_i;

  ppl_sram_sp #(
      .Depth(Depth),
      .Width(Width)
  ) dut (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  logic [Width-1:0] mem[Depth];
  bit written[Depth];
  int errors = 0;
  int reads = 0;
  int passed = 0;
  int failed = 0;

  // random single-port traffic, read data checked one cycle after the read
  task automatic traffic(int cycles, int write_percent);
    bit check = 1'b0;
    logic [Width-1:0] expected;
    repeat (cycles) begin
      @(negedge clk_i);
      if (check) begin
        reads++;
        if (rdata !== expected) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR read data %h, expected %h", rdata, expected);
          end
        end
      end
      req = $urandom_range(99) < 80;
      we = $urandom_range(99) < write_percent;
      addr = AddrWidth'($urandom_range(Depth - 1));
      wdata = Width'({$urandom, $urandom});
      check = req && !we && written[addr];
      expected = mem[addr];
      if (req && we) begin
        mem[addr] = wdata;
        written[addr] = 1'b1;
      end
    end
  endtask

  initial begin
    int start;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    repeat (2) @(negedge clk_i);
    rst_ni = 1'b1;

    // fill every word, then mixed traffic
    start  = errors;
    for (int a = 0; a < Depth; a++) begin
      @(negedge clk_i);
      req = 1'b1;
      we = 1'b1;
      addr = AddrWidth'(a);
      wdata = Width'({$urandom, $urandom});
      mem[a] = wdata;
      written[a] = 1'b1;
    end
    traffic(Cycles, 40);
    traffic(Cycles / 4, 5);
    if (errors == start && reads >= ReadsPlanned) begin
      passed++;
    end else begin
      failed++;
    end

    $display("sram: %0d reads compared (%0d planned)", reads, ReadsPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
