interface ppl_tb_if (
    input logic clk
);
  import ppl_pkg::*;

  logic rst_n;
  lite_req_t lite_req_drive;
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp_drive;
  axi_rsp_t axi_rsp;
  logic irq;
  longint unsigned cycle = 0;

  // testbench outputs fall with reset itself, not at the next drive
  assign lite_req = rst_n ? lite_req_drive : '0;
  assign axi_rsp  = rst_n ? axi_rsp_drive : '0;

  always @(posedge clk) cycle <= cycle + 1;

endinterface
