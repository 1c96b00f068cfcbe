module ppl_tb_top;
  timeunit 1ns; timeprecision 1ps;

  import ppl_pkg::*;
  import ppl_tb_pkg::*;

  localparam int unsigned ClockHalfPeriod = 5;

  logic clk = 0;
  always #(ClockHalfPeriod) clk = ~clk;

  ppl_tb_if bus (.clk(clk));

  ppl_fft_top #(
      .Cfg(DefaultCfg),
      .lite_req_t(ppl_pkg::lite_req_t),
      .lite_rsp_t(ppl_pkg::lite_rsp_t),
      .axi_req_t(ppl_pkg::axi_req_t),
      .axi_rsp_t(ppl_pkg::axi_rsp_t)
  ) dut (
      .clk_i(clk),
      .rst_ni(bus.rst_n),
      .lite_req_i(bus.lite_req),
      .lite_rsp_o(bus.lite_rsp),
      .axi_req_o(bus.axi_req),
      .axi_rsp_i(bus.axi_rsp),
      .irq_o(bus.irq)
  );

  initial begin
    string test_name;
    longint unsigned seed;
    ppl_tb_env env;
    ppl_tb_test test;

    if (!$value$plusargs("TEST=%s", test_name)) test_name = "fft_sizes";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    env  = new(bus, seed);
    test = ppl_tests_pkg::create(test_name, env);
    if (test == null) begin
      $display("%s: FAIL unknown test", test_name);
      $finish;
    end
    test.run();
    $finish;
  end

endmodule
