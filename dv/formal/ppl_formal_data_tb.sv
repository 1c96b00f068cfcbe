module ppl_formal_data_tb;

  import ppl_pkg::*;

  localparam int unsigned BankCycles = 20000;
  localparam int unsigned LoadRuns = 20;
  localparam int unsigned LoadCycles = 1000;
  localparam int unsigned TermWidth = OperandWidth + 2;
  localparam int unsigned NumPoolPorts = 4;
  localparam int unsigned Seed = 1;
  // few offsets, so that reads of the watched offset follow writes to it
  localparam int unsigned OffsetRange = 4;

  logic clk;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // pool bank
  /* verilator lint_off SYNCASYNCNET */
  logic                                          bank_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic      [ BufferWidth-1:0]                  bank_buffer;
  logic      [   BankWidth-1:0]                  bank_index;
  logic      [ OffsetWidth-1:0]                  watch;
  logic      [NumPoolPorts-1:0][BufferWidth-1:0] port_buffers;
  ppl_lane_t [NumPoolPorts-1:0]                  lanes;

  ppl_formal_pool_bank u_pool_bank (
      .clk_i        (clk),
      .rst_ni       (bank_rst_n),
      .buffer_i     (bank_buffer),
      .watch_i      (watch),
      .port_buffer_i(port_buffers),
      .lanes_i      (lanes)
  );

  // ports on other buffers, and at most one on this bank's buffer
  task automatic drive_ports();
    int target;
    target = $urandom % (NumPoolPorts * 2);
    for (int p = 0; p < NumPoolPorts; p++) begin
      lanes[p].valid  = $urandom % 2 == 0;
      lanes[p].bank   = bank_index;
      lanes[p].offset = OffsetWidth'($urandom % OffsetRange);
      lanes[p].data   = {WordWidth'($urandom), WordWidth'($urandom)};
      if (p == target) begin
        port_buffers[p] = bank_buffer;
        lanes[p].valid  = 1'b1;
      end else begin
        port_buffers[p] = bank_buffer + BufferWidth'(1 + $urandom % (NumBuffers - 1));
      end
    end
  endtask

  initial begin
    void'($urandom(Seed));
    bank_rst_n   = 1'b0;
    bank_buffer  = BufferWidth'($urandom);
    bank_index   = BankWidth'($urandom);
    watch        = OffsetWidth'($urandom % OffsetRange);
    port_buffers = '0;
    lanes        = '0;
    repeat (2) @(negedge clk);
    bank_rst_n = 1'b1;
    repeat (BankCycles) begin
      drive_ports();
      @(negedge clk);
    end
  end

  // load peak
  /* verilator lint_off SYNCASYNCNET */
  logic                   load_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                   new_job;
  logic                   inverse;
  logic                   req_ready;
  logic                   beat_go;
  logic [  DataWidth-1:0] beat_data;
  logic                   claim_ready;
  logic [BufferWidth-1:0] claim_buffer;
  logic                   loaded_ready;

  ppl_formal_load_peak u_load_peak (
      .clk_i         (clk),
      .rst_ni        (load_rst_n),
      .new_i         (new_job),
      .inverse_i     (inverse),
      .req_ready_i   (req_ready),
      .beat_go_i     (beat_go),
      .beat_data_i   (beat_data),
      .claim_ready_i (claim_ready),
      .claim_buffer_i(claim_buffer),
      .loaded_ready_i(loaded_ready)
  );

  // full-scale and small samples besides random ones
  function automatic logic [SampleWidth-1:0] random_sample();
    case ($urandom % 4)
      0: return SampleWidth'(16'h8000);
      1: return SampleWidth'(16'h7fff);
      2: return SampleWidth'($urandom % 8) - SampleWidth'(4);
      default: return SampleWidth'($urandom);
    endcase
  endfunction

  task automatic drive_load(int unsigned pace);
    new_job   = $urandom % 4 == 0;
    inverse   = $urandom % 2 == 0;
    req_ready = $urandom % pace == 0;
    beat_go   = $urandom % pace == 0;
    for (int k = 0; k < DataWidth / SampleWidth; k++) begin
      beat_data[k*SampleWidth+:SampleWidth] = random_sample();
    end
    claim_ready  = $urandom % pace == 0;
    claim_buffer = BufferWidth'($urandom);
    loaded_ready = $urandom % pace == 0;
  endtask

  initial begin
    load_rst_n = 1'b0;
    new_job = 1'b0;
    inverse = 1'b0;
    req_ready = 1'b0;
    beat_go = 1'b0;
    beat_data = '0;
    claim_ready = 1'b0;
    claim_buffer = '0;
    loaded_ready = 1'b0;
    for (int run = 0; run < LoadRuns; run++) begin
      load_rst_n = 1'b0;
      repeat (2) @(negedge clk);
      load_rst_n = 1'b1;
      repeat (LoadCycles) begin
        drive_load(1 + run % 3);
        @(negedge clk);
      end
    end
  end

  // winograd kernels
  logic signed [TermWidth-1:0] term_re[5];
  logic signed [TermWidth-1:0] term_im[5];
  logic        [          1:0] half;

  ppl_formal_winograd #(
      .TermWidth(TermWidth)
  ) u_winograd (
      .clk_i    (clk),
      .term_re_i(term_re),
      .term_im_i(term_im),
      .half_i   (half)
  );

  // extreme terms besides random ones
  function automatic logic signed [TermWidth-1:0] random_term();
    case ($urandom % 4)
      0: return {1'b1, (TermWidth - 1)'(0)};
      1: return {1'b0, {(TermWidth - 1) {1'b1}}};
      default: return TermWidth'($urandom);
    endcase
  endfunction

  initial begin
    forever begin
      for (int leg = 0; leg < $size(term_re); leg++) begin
        term_re[leg] = random_term();
        term_im[leg] = random_term();
      end
      half = 2'($urandom);
      @(negedge clk);
    end
  end

  // one result per harness
  initial begin
    int passed;
    int failed;

    #(10 * (BankCycles + LoadRuns * (LoadCycles + 2) + 10));
    passed = 0;
    failed = 0;
    if (u_pool_bank.failures == 0 && u_pool_bank.checks != 0) passed++;
    else failed++;
    $display("pool bank: %0d assertion failures, %0d reads of the watched offset checked",
             u_pool_bank.failures, u_pool_bank.checks);
    if (u_load_peak.failures == 0 && u_load_peak.jobs != 0 && u_load_peak.inverse_jobs != 0)
      passed++;
    else failed++;
    $display("load peak: %0d assertion failures, %0d jobs loaded, %0d of them inverse",
             u_load_peak.failures, u_load_peak.jobs, u_load_peak.inverse_jobs);
    if (u_winograd.failures == 0 && u_winograd.checks != 0 && u_winograd.differences != 0) passed++;
    else failed++;
    $display("winograd: %0d assertion failures, %0d cycles checked, %0d differing before the fill",
             u_winograd.failures, u_winograd.checks, u_winograd.differences);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
