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

  // buffer pool and DMA, run beside the maps with their own reset
  localparam int unsigned UnitCycles = 20000;
  localparam int unsigned NumReaders = 2;
  localparam int unsigned NumWriters = 2;

  /* verilator lint_off SYNCASYNCNET */
  logic                             unit_rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                             units_done;

  logic                             load_claim_valid;
  logic                             dst_claim_valid;
  logic                             head_has_dst;
  logic                             load_release_valid;
  logic           [BufferWidth-1:0] load_release_buffer;
  logic                             drain_release_valid;
  logic           [BufferWidth-1:0] drain_release_buffer;
  logic           [ NumBuffers-1:0] load_to_source;
  logic           [ NumBuffers-1:0] source_to_destination;
  logic           [ NumBuffers-1:0] destination_to_source;
  logic           [ NumBuffers-1:0] destination_to_drain;
  logic                             load_claim_pending;
  logic                             dst_claim_pending;
  logic           [ NumBuffers-1:0] load_held;
  logic           [ NumBuffers-1:0] source_held;
  logic           [ NumBuffers-1:0] destination_held;
  logic           [ NumBuffers-1:0] drain_held;

  logic                             ar_ready;
  logic                             r_valid;
  axi_r_t                           r_payload;
  logic                             aw_ready;
  logic                             w_ready;
  logic                             b_valid;
  axi_b_t                           b_payload;
  logic           [ NumReaders-1:0] rd_req_valid;
  ppl_dma_req_t   [ NumReaders-1:0] rd_req;
  logic           [ NumReaders-1:0] rd_data_ready;
  logic           [ NumWriters-1:0] wr_req_valid;
  ppl_dma_req_t   [ NumWriters-1:0] wr_req;
  logic           [ NumWriters-1:0] wr_data_valid;
  ppl_dma_wdata_t [ NumWriters-1:0] wr_data;
  axi_req_t                         axi_req;
  logic           [ NumReaders-1:0] rd_req_ready;
  logic           [ NumWriters-1:0] wr_req_ready;
  logic           [ NumWriters-1:0] wr_data_ready;
  logic                             read_owed;
  logic                             read_last_due;
  logic                             write_response_owed;

  // results per size
  int                               bank_failures         [NumSizes];
  int                               load_failures         [NumSizes];
  int                               drain_failures        [NumSizes];
  int                               pass_failures         [NumSizes] [MaxJobPasses];
  logic                             load_done             [NumSizes];
  logic                             drain_done            [NumSizes];
  logic                             pass_done             [NumSizes] [MaxJobPasses];
  int                               pass_count            [NumSizes];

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

  ppl_formal_pool u_pool (
      .clk_i                  (clk),
      .rst_ni                 (unit_rst_n),
      .load_claim_valid_i     (load_claim_valid),
      .dst_claim_valid_i      (dst_claim_valid),
      .head_has_dst_i         (head_has_dst),
      .load_release_valid_i   (load_release_valid),
      .load_release_buffer_i  (load_release_buffer),
      .drain_release_valid_i  (drain_release_valid),
      .drain_release_buffer_i (drain_release_buffer),
      .load_to_source_i       (load_to_source),
      .source_to_destination_i(source_to_destination),
      .destination_to_source_i(destination_to_source),
      .destination_to_drain_i (destination_to_drain),
      .load_claim_pending_o   (load_claim_pending),
      .dst_claim_pending_o    (dst_claim_pending),
      .load_held_o            (load_held),
      .source_held_o          (source_held),
      .destination_held_o     (destination_held),
      .drain_held_o           (drain_held)
  );

  ppl_formal_dma #(
      .NumReaders(NumReaders),
      .NumWriters(NumWriters)
  ) u_dma (
      .clk_i                (clk),
      .rst_ni               (unit_rst_n),
      .ar_ready_i           (ar_ready),
      .r_valid_i            (r_valid),
      .r_i                  (r_payload),
      .aw_ready_i           (aw_ready),
      .w_ready_i            (w_ready),
      .b_valid_i            (b_valid),
      .b_i                  (b_payload),
      .rd_req_valid_i       (rd_req_valid),
      .rd_req_i             (rd_req),
      .rd_data_ready_i      (rd_data_ready),
      .wr_req_valid_i       (wr_req_valid),
      .wr_req_i             (wr_req),
      .wr_data_valid_i      (wr_data_valid),
      .wr_data_i            (wr_data),
      .axi_req_o            (axi_req),
      .rd_req_ready_o       (rd_req_ready),
      .wr_req_ready_o       (wr_req_ready),
      .wr_data_ready_o      (wr_data_ready),
      .read_owed_o          (read_owed),
      .read_last_due_o      (read_last_due),
      .write_response_owed_o(write_response_owed)
  );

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

  // buffer pool users, always within their rules
  function automatic logic [BufferWidth-1:0] pick(logic [NumBuffers-1:0] held);
    int start;
    start = $urandom % NumBuffers;
    for (int k = 0; k < NumBuffers; k++) begin
      if (held[(start+k)%NumBuffers]) begin
        return BufferWidth'((start + k) % NumBuffers);
      end
    end
    return '0;
  endfunction

  function automatic logic [NumBuffers-1:0] some_of(logic [NumBuffers-1:0] held);
    return held & NumBuffers'($urandom) & NumBuffers'($urandom);
  endfunction

  task automatic drive_pool();
    logic [NumBuffers-1:0] released;
    load_claim_valid = load_claim_pending || ($urandom % 4 == 0);
    dst_claim_valid = dst_claim_pending || ($urandom % 8 == 0);
    head_has_dst = destination_held != '0 && ($urandom % 2 == 0);
    load_release_valid = load_held != '0 && ($urandom % 8 == 0);
    load_release_buffer = pick(load_held);
    drain_release_valid = drain_held != '0 && ($urandom % 4 == 0);
    drain_release_buffer = pick(drain_held);
    released = load_release_valid ? NumBuffers'(1) << load_release_buffer : '0;
    load_to_source = some_of(load_held & ~released);
    source_to_destination = some_of(source_held);
    destination_to_drain = some_of(destination_held);
    destination_to_source = some_of(destination_held & ~destination_to_drain);
  endtask

  // DMA clients and memory, always within their rules
  logic [NumReaders-1:0] rd_req_taken;
  logic [NumWriters-1:0] wr_req_taken;
  logic [NumWriters-1:0] wr_data_taken;
  logic                  r_taken;
  logic                  b_taken;
  logic [NumWriters-1:0] writing;
  int                    write_beats_left    [NumWriters];

  // traffic seen, so that a quiet run cannot pass
  int                    read_bursts = 0;
  int                    write_bursts = 0;
  int                    write_transfers = 0;
  int                    buffer_claims = 0;
  int                    buffer_releases = 0;

  always_ff @(posedge clk) begin
    if (unit_rst_n) begin
      read_bursts <= read_bursts + int'(r_valid && axi_req.r_ready && r_payload.last);
      write_bursts <= write_bursts + int'(b_valid && axi_req.b_ready);
      write_transfers <= write_transfers + $countones(wr_req_valid & wr_req_ready);
      buffer_claims <= buffer_claims + int'(u_pool.load_grant) + int'(u_pool.dst_grant);
      buffer_releases <= buffer_releases + int'(load_release_valid) + int'(drain_release_valid);
    end
  end

  always_ff @(posedge clk) begin
    rd_req_taken  <= rd_req_valid & rd_req_ready;
    wr_req_taken  <= wr_req_valid & wr_req_ready;
    wr_data_taken <= wr_data_valid & wr_data_ready;
    r_taken       <= r_valid && axi_req.r_ready;
    b_taken       <= b_valid && axi_req.b_ready;
  end

  function automatic ppl_dma_req_t random_request();
    ppl_dma_req_t request;
    localparam int unsigned NumStrides = 8;
    localparam int unsigned Strides[NumStrides] = '{1, 1, 2, 3, 4, 5, 7, 65535};
    if ($urandom % 2 == 0) begin
      request.addr = AddrWidth'($urandom % 8192);
    end else begin
      request.addr = AddrWidth'({$urandom, $urandom});
    end
    request.addr[3:0] = '0;
    request.beats = DmaBeatsWidth'(1 + $urandom % 6);
    request.stride = StrideWidth'(Strides[$urandom%NumStrides]);
    request.tag = DmaTagWidth'($urandom);
    return request;
  endfunction

  task automatic drive_dma();
    for (int c = 0; c < NumReaders; c++) begin
      if (!rd_req_valid[c] || rd_req_taken[c]) begin
        rd_req_valid[c] = $urandom % 4 == 0;
        rd_req[c] = random_request();
      end
      rd_data_ready[c] = $urandom % 4 != 0;
    end

    for (int c = 0; c < NumWriters; c++) begin
      if (wr_req_taken[c]) begin
        writing[c] = 1'b1;
        write_beats_left[c] = int'(wr_req[c].beats);
      end
      if (wr_data_taken[c]) begin
        write_beats_left[c]--;
        writing[c] = write_beats_left[c] != 0;
      end
      if (writing[c]) begin
        wr_req_valid[c] = 1'b0;
      end else if (!wr_req_valid[c] || wr_req_taken[c]) begin
        wr_req_valid[c] = $urandom % 4 == 0;
        wr_req[c] = random_request();
      end
      if (!writing[c]) begin
        wr_data_valid[c] = 1'b0;
      end else if (!wr_data_valid[c] || wr_data_taken[c]) begin
        wr_data_valid[c] = $urandom % 4 != 0;
        wr_data[c].data  = {$urandom, $urandom, $urandom, $urandom};
        wr_data[c].strb  = '1;
        wr_data[c].last  = write_beats_left[c] == 1;
      end
    end

    ar_ready = $urandom % 4 != 0;
    aw_ready = $urandom % 4 != 0;
    w_ready  = $urandom % 4 != 0;
    if (!r_valid || r_taken) begin
      r_valid = read_owed && ($urandom % 4 != 0);
      r_payload.id = '0;
      r_payload.data = {$urandom, $urandom, $urandom, $urandom};
      r_payload.resp = ($urandom % 32 == 0) ? 2'b10 : 2'b00;
      r_payload.last = read_last_due;
    end
    if (!b_valid || b_taken) begin
      b_valid = write_response_owed && ($urandom % 2 == 0);
      b_payload.id = '0;
      b_payload.resp = ($urandom % 16 == 0) ? 2'b10 : 2'b00;
    end
  endtask

  initial begin
    unit_rst_n = 1'b0;
    units_done = 1'b0;
    load_claim_valid = 1'b0;
    dst_claim_valid = 1'b0;
    head_has_dst = 1'b0;
    load_release_valid = 1'b0;
    load_release_buffer = '0;
    drain_release_valid = 1'b0;
    drain_release_buffer = '0;
    load_to_source = '0;
    source_to_destination = '0;
    destination_to_source = '0;
    destination_to_drain = '0;
    ar_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    r_valid = 1'b0;
    r_payload = '0;
    b_valid = 1'b0;
    b_payload = '0;
    rd_req_valid = '0;
    rd_req = '0;
    rd_data_ready = '0;
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    writing = '0;
    for (int c = 0; c < NumWriters; c++) begin
      write_beats_left[c] = 0;
    end

    repeat (2) @(negedge clk);
    unit_rst_n = 1'b1;
    repeat (UnitCycles) begin
      drive_pool();
      drive_dma();
      @(negedge clk);
    end

    // held in reset from here on, because the stimulus no longer follows the rules
    unit_rst_n = 1'b0;
    units_done = 1'b1;
  end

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

    wait (units_done);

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
    if (u_pool.failures == 0 && buffer_claims != 0 && buffer_releases != 0) passed++;
    else failed++;
    $display("buffer pool: %0d assertion failures, %0d claims, %0d releases", u_pool.failures,
             buffer_claims, buffer_releases);
    if (u_dma.failures == 0 && read_bursts != 0 && write_bursts != 0) passed++;
    else failed++;
    $display("dma: %0d assertion failures, %0d read bursts, %0d write bursts, %0d write transfers",
             u_dma.failures, read_bursts, write_bursts, write_transfers);
    if (unfinished_runs == 0) passed++;
    else failed++;
    $display("runs that did not finish: %0d", unfinished_runs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
