module tb_ppl_fifo;

  localparam int unsigned Depth = 5;
  localparam int unsigned CountWidth = $clog2(Depth + 1);
  localparam int unsigned MaxCycles = 200_000;

  // phase lengths in cycles
  localparam int Balanced = 4000;
  localparam int Filling = 2000;
  localparam int Emptying = 2000;
  localparam int BeforeReset = 200;
  localparam int AfterReset = 3000;

  // Planned counts: every cycle out of reset is compared, the reset cycle and the final drain
  // included. The words that leave depend on the handshakes and are held to a floor of one word
  // per ten cycles, which every phase clears several times over.
  localparam int CyclesPlanned = Balanced + Filling + Emptying + BeforeReset + 1 + AfterReset +
      Depth + 2;
  localparam int WordsPlanned = CyclesPlanned / 10;

  typedef logic [11:0] payload_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  logic flush = 1'b0;
  logic in_valid = 1'b0;
  logic in_ready;
  payload_t in_data = '0;
  logic out_valid;
  logic out_ready = 1'b0;
  payload_t out_data;
  logic [CountWidth-1:0] count;

  bit in_taken = 1'b0;
  payload_t model[$];
  int cycles_compared = 0;
  int words_compared = 0;

  always #1 clk = !clk;

  initial #0.2 rst_n = 1'b0;

  ppl_fifo #(
      .T    (payload_t),
      .Depth(Depth)
  ) dut (
      .clk_i  (clk),
      .rst_ni (rst_n),
      .flush_i(flush),
      .valid_i(in_valid),
      .ready_o(in_ready),
      .data_i (in_data),
      .valid_o(out_valid),
      .ready_i(out_ready),
      .data_o (out_data),
      .count_o(count)
  );

  `include "tb_ppl_check.svh"

  // scoreboard, sampled just before every rising edge
  always @(posedge clk) begin
    count_cycle();
    in_taken = in_valid && in_ready;
    if (rst_n) begin
      check(count == CountWidth'(model.size()), "fill level");
      check(out_valid == (model.size() != 0), "valid follows fill level");
      check(in_ready == (model.size() < Depth), "ready follows fill level");
      cycles_compared++;
      if (out_valid && model.size() != 0) begin
        check(out_data == model[0], "head data");
        if (out_ready && !flush) words_compared++;
      end
      if (flush) model.delete();
      else begin
        if (out_valid && out_ready) void'(model.pop_front());
        if (in_valid && in_ready) model.push_back(in_data);
      end
    end else begin
      model.delete();
    end
  end

  // producer keeps its offer until taken
  task automatic drive(input int cycles_to_run, input int push_percent, input int pop_percent);
    repeat (cycles_to_run) begin
      @(negedge clk);
      if (!in_valid || in_taken) begin
        in_valid = ($urandom_range(99) < push_percent);
        in_data  = payload_t'($urandom);
      end
      out_ready = ($urandom_range(99) < pop_percent);
      flush = ($urandom_range(999) == 0);
    end
  endtask

  initial begin
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    drive(Balanced, 50, 50);
    drive(Filling, 90, 20);
    drive(Emptying, 20, 90);

    // reset with data inside
    drive(BeforeReset, 90, 10);
    @(negedge clk);
    rst_n = 1'b0;
    in_valid = 1'b0;
    @(negedge clk);
    check(!out_valid && count == '0, "empty after reset");
    rst_n = 1'b1;
    drive(AfterReset, 60, 60);

    in_valid = 1'b0;
    out_ready = 1'b1;
    flush = 1'b0;
    repeat (Depth + 2) @(negedge clk);
    check(!out_valid && model.size() == 0, "drained at end");

    $display("fifo: %0d cycles compared (%0d planned), %0d words compared (%0d planned)",
             cycles_compared, CyclesPlanned, words_compared, WordsPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
