module ppl_formal_tb;

  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;

  localparam int unsigned NumSizes = 10;
  localparam int unsigned MaxJobPasses = 4;
  localparam int unsigned WatchRange = 128;
  localparam int unsigned RunCycleLimit = 2000;
  localparam int unsigned Seed = 1;

  // exponents of every size up to 128 points
  localparam int unsigned Exponent2[NumSizes] = '{2, 3, 2, 4, 2, 3, 5, 2, 3, 7};
  localparam int unsigned Exponent3[NumSizes] = '{1, 1, 2, 1, 1, 2, 1, 3, 1, 0};
  localparam int unsigned Exponent5[NumSizes] = '{0, 0, 0, 0, 1, 0, 0, 0, 1, 0};

  logic                  clk;
  // the harnesses capture the watched index while in reset, so the reset is also sampled
  /* verilator lint_off SYNCASYNCNET */
  logic                  rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                  ready;
  logic                  beat_valid;
  logic                  beat_ctx;
  logic                  full_rate;
  logic [IndexWidth-1:0] watch;
  logic [IndexWidth-1:0] first;
  logic [IndexWidth-1:0] second;

  // results per size
  int                    bank_failures [NumSizes];
  int                    load_failures [NumSizes];
  int                    drain_failures[NumSizes];
  int                    pass_failures [NumSizes] [MaxJobPasses];
  logic                  load_done     [NumSizes];
  logic                  drain_done    [NumSizes];
  logic                  pass_done     [NumSizes] [MaxJobPasses];
  int                    pass_count    [NumSizes];

  for (genvar size = 0; size < NumSizes; size++) begin : g_size
    localparam int unsigned P2 = Exponent2[size];
    localparam int unsigned P3 = Exponent3[size];
    localparam int unsigned P5 = Exponent5[size];
    localparam int unsigned Size = size_of(P2, P3, P5);
    localparam int unsigned Passes = num_passes(P2, P3, P5);

    logic [IndexWidth-1:0] local_watch;
    logic [           1:0] load_contexts_done;

    assign local_watch = IndexWidth'(32'(watch) % Size);
    assign pass_count[size] = Passes;

    ppl_formal_bank #(
        .P2(P2),
        .P3(P3),
        .P5(P5)
    ) u_bank (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .first_i (IndexWidth'(32'(first) % Size)),
        .second_i(IndexWidth'(32'(second) % Size))
    );

    ppl_formal_load #(
        .P2(P2),
        .P3(P3),
        .P5(P5)
    ) u_load (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .beat_valid_i(beat_valid),
        .beat_ctx_i  (beat_ctx),
        .watch_i     (local_watch),
        .done_o      (load_contexts_done)
    );

    ppl_formal_drain #(
        .P2(P2),
        .P3(P3),
        .P5(P5)
    ) u_drain (
        .clk_i  (clk),
        .rst_ni (rst_n),
        .ready_i(ready),
        .watch_i(local_watch),
        .done_o (drain_done[size])
    );

    // the second context only runs when the beats are interleaved
    assign load_done[size] = load_contexts_done[0] && (full_rate || load_contexts_done[1]);
    assign bank_failures[size] = u_bank.failures;
    assign load_failures[size] = u_load.failures;
    assign drain_failures[size] = u_drain.failures;

    for (genvar pass = 0; pass < MaxJobPasses; pass++) begin : g_pass
      if (pass < Passes) begin : g_used
        ppl_formal_pass #(
            .P2  (P2),
            .P3  (P3),
            .P5  (P5),
            .Pass(pass)
        ) u_pass (
            .clk_i  (clk),
            .rst_ni (rst_n),
            .ready_i(ready),
            .watch_i(local_watch),
            .done_o (pass_done[size][pass])
        );

        assign pass_failures[size][pass] = u_pass.failures;
      end else begin : g_unused
        assign pass_done[size][pass] = 1'b1;
        assign pass_failures[size][pass] = 0;
      end
    end
  end

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  function automatic logic all_done();
    for (int size = 0; size < NumSizes; size++) begin
      if (!load_done[size] || !drain_done[size]) begin
        return 1'b0;
      end
      for (int pass = 0; pass < MaxJobPasses; pass++) begin
        if (!pass_done[size][pass]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // stimulus changes on the falling edge
  task automatic drive_random();
    ready = full_rate || ($urandom % 4 != 0);
    beat_valid = full_rate || ($urandom % 4 != 0);
    beat_ctx = !full_rate && ($urandom % 2 == 1);
  endtask

  int unfinished_runs;

  initial begin
    int passed;
    int failed;

    void'($urandom(Seed));
    rst_n = 1'b0;
    ready = 1'b1;
    beat_valid = 1'b0;
    beat_ctx = 1'b0;
    full_rate = 1'b1;
    watch = '0;
    first = '0;
    second = '0;
    unfinished_runs = 0;

    // every pair of storage indices through the bank map
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int a = 0; a < WatchRange; a++) begin
      for (int b = 0; b < WatchRange; b++) begin
        first  = IndexWidth'(a);
        second = IndexWidth'(b);
        @(negedge clk);
      end
    end

    // one run per watched index, once at full rate and once with random gaps
    for (int index = 0; index < WatchRange; index++) begin
      for (int mode = 0; mode < 2; mode++) begin
        int cycles;
        rst_n = 1'b0;
        watch = IndexWidth'(index);
        full_rate = mode == 0;
        ready = 1'b1;
        beat_valid = 1'b0;
        beat_ctx = 1'b0;
        repeat (2) @(negedge clk);
        rst_n  = 1'b1;
        cycles = 0;
        while (!all_done() && cycles < RunCycleLimit) begin
          drive_random();
          @(negedge clk);
          cycles++;
        end
        // a few idle cycles so that the checks after the last beat are sampled
        repeat (4) begin
          drive_random();
          @(negedge clk);
        end
        if (!all_done()) begin
          unfinished_runs++;
          $display("run with watched index %0d, mode %0d, did not finish", index, mode);
        end
      end
    end

    // one result per harness instance
    passed = 0;
    failed = 0;
    for (int size = 0; size < NumSizes; size++) begin
      string name;
      name = $sformatf("%0d points", size_of(Exponent2[size], Exponent3[size], Exponent5[size]));
      if (bank_failures[size] == 0) passed++;
      else failed++;
      $display("%s bank map: %0d assertion failures", name, bank_failures[size]);
      if (load_failures[size] == 0) passed++;
      else failed++;
      $display("%s load map: %0d assertion failures", name, load_failures[size]);
      if (drain_failures[size] == 0) passed++;
      else failed++;
      $display("%s drain map: %0d assertion failures", name, drain_failures[size]);
      for (int pass = 0; pass < pass_count[size]; pass++) begin
        if (pass_failures[size][pass] == 0) passed++;
        else failed++;
        $display("%s pass %0d: %0d assertion failures", name, pass, pass_failures[size][pass]);
      end
    end
    if (unfinished_runs == 0) passed++;
    else failed++;
    $display("runs that did not finish: %0d", unfinished_runs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
