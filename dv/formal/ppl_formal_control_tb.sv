module ppl_formal_control_tb;

  import ppl_pkg::*;

  localparam int unsigned Runs = 300;
  localparam int unsigned RunCycles = 400;
  localparam int unsigned Seed = 7;

  logic clk;
  // the harnesses sample their run options while in reset
  /* verilator lint_off SYNCASYNCNET */
  logic rst_n;
  /* verilator lint_on SYNCASYNCNET */

  function automatic logic chance(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  // completion stage, free and with a bounded bus
  typedef struct packed {
    logic                     new_job;
    logic                     mark;
    logic                     token;
    logic [3:0]               error;
    logic [TagWidth-1:0]      tag;
    logic [ExpWidth-1:0]      exponent;
    logic [MagWidth-1:0]      peak;
    logic [SatWidth-1:0]      sat_count;
    logic                     result_go;
    logic                     drain_done_go;
    logic                     drain_error;
    logic                     req_ready;
    logic                     data_ready;
    logic                     done_go;
    logic                     done_error;
    logic                     free_one;
    logic                     free_all;
    logic                     clear;
    logic [RingLog2Width-1:0] log2;
    logic [AddrWidth-1:0]     base;
  } completion_choice_t;

  completion_choice_t completion_choice[2];

  for (genvar bounded = 0; bounded < 2; bounded++) begin : g_completion
    ppl_formal_order_completion #(
        .BusLatency     (bounded ? 1 : 0),
        .SoftwareLatency(bounded ? 1 : 0),
        .RecordBound    (bounded ? 8 : 0)
    ) u_harness (
        .clk_i          (clk),
        .rst_ni         (rst_n),
        .new_i          (completion_choice[bounded].new_job),
        .mark_i         (completion_choice[bounded].mark),
        .token_i        (completion_choice[bounded].token),
        .error_i        (completion_choice[bounded].error),
        .tag_i          (completion_choice[bounded].tag),
        .exponent_i     (completion_choice[bounded].exponent),
        .peak_i         (completion_choice[bounded].peak),
        .sat_count_i    (completion_choice[bounded].sat_count),
        .result_go_i    (completion_choice[bounded].result_go),
        .drain_done_go_i(completion_choice[bounded].drain_done_go),
        .drain_error_i  (completion_choice[bounded].drain_error),
        .req_ready_i    (completion_choice[bounded].req_ready),
        .data_ready_i   (completion_choice[bounded].data_ready),
        .done_go_i      (completion_choice[bounded].done_go),
        .done_error_i   (completion_choice[bounded].done_error),
        .free_one_i     (completion_choice[bounded].free_one),
        .free_all_i     (completion_choice[bounded].free_all),
        .clear_i        (completion_choice[bounded].clear),
        .log2_i         (completion_choice[bounded].log2),
        .base_i         (completion_choice[bounded].base)
    );
  end

  // descriptor queue, free and with a bounded bus
  typedef struct packed {
    logic                enable;
    logic                post;
    logic                fill;
    logic                req_ready;
    logic                beat_go;
    logic                beat_error;
    logic                cut;
    logic [TagWidth-1:0] garbage;
    logic                job_ready;
  } queue_choice_t;

  queue_choice_t queue_choice[2];

  for (genvar bounded = 0; bounded < 2; bounded++) begin : g_queue
    ppl_formal_order_queue #(
        .BusLatency(bounded ? 2 : 0),
        .QueueBound(bounded ? 12 : 0)
    ) u_harness (
        .clk_i       (clk),
        .rst_ni      (rst_n),
        .enable_i    (queue_choice[bounded].enable),
        .post_i      (queue_choice[bounded].post),
        .fill_i      (queue_choice[bounded].fill),
        .req_ready_i (queue_choice[bounded].req_ready),
        .beat_go_i   (queue_choice[bounded].beat_go),
        .beat_error_i(queue_choice[bounded].beat_error),
        .cut_i       (queue_choice[bounded].cut),
        .garbage_i   (queue_choice[bounded].garbage),
        .job_ready_i (queue_choice[bounded].job_ready)
    );
  end

  // load and completion with the fence, bounded in every other run
  typedef struct packed {
    logic                   bounded;
    logic                   new_job;
    logic                   fence;
    logic                   reject;
    logic                   req_ready;
    logic                   beat_go;
    logic                   beat_error;
    logic                   cut;
    logic                   claim_ready;
    logic [BufferWidth-1:0] claim_buffer;
    logic                   result_go;
    logic                   drain_done_go;
    logic                   drain_error;
    logic                   done_go;
    logic                   done_error;
    logic                   free_one;
    logic                   free_all;
  } fence_choice_t;

  fence_choice_t fence_choice;

  ppl_formal_order_fence #(
      .BusLatency(2),
      .FenceBound(3)
  ) u_fence (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .bounded_i      (fence_choice.bounded),
      .new_i          (fence_choice.new_job),
      .fence_i        (fence_choice.fence),
      .reject_i       (fence_choice.reject),
      .req_ready_i    (fence_choice.req_ready),
      .beat_go_i      (fence_choice.beat_go),
      .beat_error_i   (fence_choice.beat_error),
      .cut_i          (fence_choice.cut),
      .claim_ready_i  (fence_choice.claim_ready),
      .claim_buffer_i (fence_choice.claim_buffer),
      .result_go_i    (fence_choice.result_go),
      .drain_done_go_i(fence_choice.drain_done_go),
      .drain_error_i  (fence_choice.drain_error),
      .done_go_i      (fence_choice.done_go),
      .done_error_i   (fence_choice.done_error),
      .free_one_i     (fence_choice.free_one),
      .free_all_i     (fence_choice.free_all)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // stimulus changes on the falling edge
  task automatic drive_random(logic fence_bounded);
    for (int k = 0; k < 2; k++) begin
      completion_choice[k].new_job = chance(50);
      completion_choice[k].mark = chance(8);
      completion_choice[k].token = chance(40);
      completion_choice[k].error = 4'($urandom_range(15));
      completion_choice[k].tag = TagWidth'($urandom);
      completion_choice[k].exponent = ExpWidth'($urandom);
      completion_choice[k].peak = MagWidth'($urandom);
      completion_choice[k].sat_count = SatWidth'($urandom);
      completion_choice[k].result_go = chance(60);
      completion_choice[k].drain_done_go = chance(50);
      completion_choice[k].drain_error = chance(10);
      completion_choice[k].req_ready = chance(60);
      completion_choice[k].data_ready = chance(60);
      completion_choice[k].done_go = chance(40);
      completion_choice[k].done_error = chance(10);
      completion_choice[k].free_one = chance(30);
      completion_choice[k].free_all = chance(5);
      completion_choice[k].clear = chance(10);
      completion_choice[k].log2 = RingLog2Width'($urandom_range(4));
      completion_choice[k].base = AddrWidth'({$urandom, $urandom}) << 4;

      queue_choice[k].enable = chance(90);
      queue_choice[k].post = chance(50);
      queue_choice[k].fill = chance(k == 0 ? 5 : 20);
      queue_choice[k].req_ready = chance(60);
      queue_choice[k].beat_go = chance(70);
      queue_choice[k].beat_error = chance(k == 0 ? 5 : 15);
      queue_choice[k].cut = chance(50);
      queue_choice[k].garbage = TagWidth'($urandom);
      queue_choice[k].job_ready = chance(60);
    end

    fence_choice.bounded = fence_bounded;
    fence_choice.new_job = chance(40);
    fence_choice.fence = chance(40);
    fence_choice.reject = chance(20);
    fence_choice.req_ready = chance(60);
    fence_choice.beat_go = chance(70);
    fence_choice.beat_error = chance(5);
    fence_choice.cut = chance(30);
    fence_choice.claim_ready = chance(60);
    fence_choice.claim_buffer = BufferWidth'($urandom);
    fence_choice.result_go = chance(60);
    fence_choice.drain_done_go = chance(50);
    fence_choice.drain_error = chance(10);
    fence_choice.done_go = chance(40);
    fence_choice.done_error = chance(10);
    fence_choice.free_one = chance(30);
    fence_choice.free_all = chance(5);
  endtask

  initial begin
    int passed;
    int failed;
    int failures[5];
    string names[5];

    void'($urandom(Seed));
    rst_n = 1'b0;
    drive_random(1'b0);

    // short runs from reset, so that the marked jobs fall at every position
    for (int run = 0; run < Runs; run++) begin
      logic fence_bounded;
      fence_bounded = run % 2 == 1;
      rst_n = 1'b0;
      drive_random(fence_bounded);
      repeat (2) @(negedge clk);
      rst_n = 1'b1;
      repeat (RunCycles) begin
        drive_random(fence_bounded);
        @(negedge clk);
      end
    end

    names[0] = "completion, free bus";
    failures[0] = g_completion[0].u_harness.failures + g_completion[0].u_harness.u_records.failures;
    names[1] = "completion, bus within 1 cycle";
    failures[1] = g_completion[1].u_harness.failures + g_completion[1].u_harness.u_records.failures;
    names[2] = "descriptor queue, free bus";
    failures[2] = g_queue[0].u_harness.failures;
    names[3] = "descriptor queue, bus within 2 cycles";
    failures[3] = g_queue[1].u_harness.failures;
    names[4] = "load and completion with fence";
    failures[4] = u_fence.failures + u_fence.u_records.failures;

    passed = 0;
    failed = 0;
    for (int k = 0; k < 5; k++) begin
      if (failures[k] == 0) passed++;
      else failed++;
      $display("%s: %0d assertion failures", names[k], failures[k]);
    end

    // checks that saw nothing count as failed
    for (int k = 0; k < 2; k++) begin
      int pairs;
      pairs = k == 0 ? g_completion[0].u_harness.pairs_checked :
          g_completion[1].u_harness.pairs_checked;
      if (pairs != 0) passed++;
      else failed++;
      $display("%s: %0d marked pairs checked", names[k], pairs);
    end
    for (int k = 0; k < 2; k++) begin
      int jobs;
      int cuts;
      jobs = k == 0 ? g_queue[0].u_harness.jobs_checked : g_queue[1].u_harness.jobs_checked;
      cuts = k == 0 ? g_queue[0].u_harness.cut_transfers : g_queue[1].u_harness.cut_transfers;
      if (jobs != 0 && cuts != 0) passed++;
      else failed++;
      $display("%s: %0d jobs checked, %0d fetches cut short", names[k+2], jobs, cuts);
    end
    if (u_fence.fenced_requests != 0 && u_fence.releases_after_full != 0) passed++;
    else failed++;
    $display("%s: %0d fenced requests, %0d released after a full completion ring", names[4],
             u_fence.fenced_requests, u_fence.releases_after_full);

    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
