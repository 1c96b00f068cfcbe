module tb_ppl_completion;
  import ppl_pkg::*;

  localparam int unsigned MaxCycles = 300_000;

  // planned counts: the jobs of every phase that runs to the end, each one record and one
  // completion pulse, and none of the phases cut by a reset
  localparam int RecordsPlanned = 700 + 3 + 20 + 16 + 300 + 200 + 400 + 300;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  ppl_regs_cfg_t cfg;
  logic result_valid = 1'b0;
  logic result_ready;
  ppl_result_t result;
  logic token_valid = 1'b0;
  logic token_ready;
  ppl_result_t token;
  logic drain_done_valid = 1'b0;
  ppl_dma_done_t drain_done;
  logic req_valid;
  logic req_ready = 1'b0;
  ppl_dma_req_t req;
  logic wdata_valid;
  logic wdata_ready = 1'b0;
  ppl_dma_wdata_t wdata;
  logic done_valid = 1'b0;
  ppl_dma_done_t done;
  logic [15:0] cring_prod;
  logic cpl_done;
  logic cpl_error;
  logic [15:0] cpl_error_index;
  logic busy;
  logic [7:0] owed_seq;

  always #1 clk = !clk;

  initial #0.2 rst_n = 1'b0;

  ppl_completion dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .cfg_i             (cfg),
      .result_valid_i    (result_valid),
      .result_ready_o    (result_ready),
      .result_i          (result),
      .token_valid_i     (token_valid),
      .token_ready_o     (token_ready),
      .token_i           (token),
      .drain_done_valid_i(drain_done_valid),
      .drain_done_i      (drain_done),
      .wr_req_valid_o    (req_valid),
      .wr_req_ready_i    (req_ready),
      .wr_req_o          (req),
      .wr_data_valid_o   (wdata_valid),
      .wr_data_ready_i   (wdata_ready),
      .wr_data_o         (wdata),
      .done_valid_i      (done_valid),
      .done_i            (done),
      .cring_prod_o      (cring_prod),
      .cpl_done_o        (cpl_done),
      .cpl_error_o       (cpl_error),
      .cpl_error_index_o (cpl_error_index),
      .busy_o            (busy),
      .owed_seq_o        (owed_seq)
  );

  `include "tb_ppl_check.svh"

  // the job stream in job order
  typedef struct {
    bit is_token;
    ppl_result_t r;
    bit drain_error;
  } job_t;

  job_t jobs[$];
  int next_job;
  logic [7:0] next_seq;
  int token_list[$];
  int result_list[$];
  int results_sent, tokens_sent, dones_sent, results_taken;
  int drain_error_percent = 10;
  int token_percent = 40;

  function automatic void make_jobs(int count);
    repeat (count) begin
      job_t j;
      j.is_token = ($urandom_range(99) < token_percent);
      j.r = {$urandom, $urandom, $urandom};
      j.r.seq = next_seq;
      if (j.is_token) begin
        j.r.error = ppl_err_e'($urandom_range(1, 7));
        if ($urandom_range(3) == 0) j.r.error = ErrFetch;
      end else begin
        j.r.error = ErrNone;
      end
      j.drain_error = !j.is_token && ($urandom_range(99) < drain_error_percent);
      if (j.is_token) token_list.push_back(jobs.size());
      else result_list.push_back(jobs.size());
      jobs.push_back(j);
      next_seq++;
    end
  endfunction

  // expected records
  function automatic ppl_cpl_t expected_record(job_t j, logic [15:0] c, int log2);
    ppl_cpl_t e = '0;
    ppl_err_e code = j.r.error;
    if (!j.is_token && j.drain_error) code = ErrDrain;
    e.phase = !c[log2];
    e.error = code;
    e.tag = j.r.tag;
    e.desc_index = j.r.desc_index;
    if (code == ErrNone || code == ErrDrain) begin
      e.exponent = j.r.exponent;
      e.peak = j.r.peak;
      e.sat_count = j.r.sat_count;
    end
    return e;
  endfunction

  // software side of the completion ring
  logic [15:0] m_write;
  logic [15:0] m_req;
  logic [15:0] m_prod;
  logic [15:0] cons_before;
  int records_seen;
  int done_pending[$];
  int req_addr_pending[$];
  int inflight, max_inflight;
  int error_records, consecutive_errors, full_stalls;
  bit last_was_error;
  int pulse_expected_index[$];
  bit pulse_expected_error[$];
  bit pulse_expected_counted[$];
  bit traffic_cut = 0;
  int records_compared = 0;
  int pulses_compared = 0;
  int done_latency_min = 1;
  int done_latency_max = 30;
  int dones_total;
  int done_error_percent = 10;
  int ready_percent = 70;
  int cons_lag = 0;
  bit auto_cons = 1;

  typedef struct {
    int due;
    bit error;
  } done_t;
  done_t done_queue[$];

  bit req_taken, wdata_taken, result_taken, token_taken, done_now;
  bit req_new = 1;
  logic [15:0] cons_at_edge;

  always @(posedge clk) begin
    count_cycle();
    req_taken = req_valid && req_ready;
    wdata_taken = wdata_valid && wdata_ready;
    result_taken = result_valid && result_ready;
    token_taken = token_valid && token_ready;
    done_now = done_valid;
    if (rst_n) begin
      if (req_valid && req_new) begin
        check(16'(m_req - cons_before) < 16'(1 << cfg.cring_log2), "record only into room");
      end
      if (req_taken) begin
        automatic longint slot = longint'(m_req) % (longint'(1) << cfg.cring_log2);
        check(req.addr == cfg.cring_base + 40'(16 * slot), "record address");
        check(req.beats == 1, "record is one beat");
        m_req++;
      end
      req_new = req_taken;
      if (wdata_taken) begin
        if (next_job < jobs.size()) begin
          automatic ppl_cpl_t e = expected_record(jobs[next_job], m_write, cfg.cring_log2);
          check(wdata.data == e, $sformatf("record %0d: %h expected %h", m_write, wdata.data, e));
          if (!traffic_cut) records_compared++;
        end else begin
          check(0, "record without a job");
        end
        check(wdata.strb == '1 && wdata.last, "record strobes and last");
        next_job++;
        m_write++;
        records_seen++;
        inflight++;
        if (inflight > max_inflight) max_inflight = inflight;
        begin
          automatic done_t d;
          d.due = cycles + $urandom_range(done_latency_min, done_latency_max);
          if (done_queue.size() != 0 && d.due < done_queue[$].due) d.due = done_queue[$].due;
          d.error = ($urandom_range(99) < done_error_percent);
          done_queue.push_back(d);
        end
      end
      if (result_taken) results_taken++;
      if (done_now) begin
        pulse_expected_index.push_back(m_prod);
        pulse_expected_error.push_back(done.error);
        pulse_expected_counted.push_back(!traffic_cut);
        if (done.error) begin
          error_records++;
          if (last_was_error) consecutive_errors++;
        end
        last_was_error = done.error;
        m_prod++;
        dones_total++;
        inflight--;
      end
      if (cpl_done) begin
        check(pulse_expected_index.size() != 0, "completion pulse without a response");
        if (pulse_expected_index.size() != 0) begin
          automatic int index = pulse_expected_index.pop_front();
          automatic bit error = pulse_expected_error.pop_front();
          automatic bit counted = pulse_expected_counted.pop_front();
          check(cpl_error == error, "error pulse");
          if (error) check(cpl_error_index == 16'(index), "error index");
          if (counted) pulses_compared++;
        end
      end else begin
        check(!cpl_error, "error pulse only with a completion");
      end
    end
    cons_before = cfg.cring_cons;
  end

  // drivers
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        result_valid = 0;
        token_valid = 0;
        drain_done_valid = 0;
        done_valid = 0;
        req_ready = 0;
        wdata_ready = 0;
        done_queue.delete();
        continue;
      end

      if (token_taken || !token_valid) begin
        token_valid = 0;
        if (tokens_sent < token_list.size() && $urandom_range(99) < 50) begin
          token_valid = 1;
          token = jobs[token_list[tokens_sent]].r;
          tokens_sent++;
        end
      end

      if (result_taken || !result_valid) begin
        result_valid = 0;
        if (results_sent < result_list.size() && $urandom_range(99) < 50) begin
          result_valid = 1;
          result = jobs[result_list[results_sent]].r;
          results_sent++;
        end
      end

      // a drain response can come before its result is taken, never before it is offered
      drain_done_valid = 0;
      if (dones_sent < results_sent && dones_sent <= results_taken && $urandom_range(99) < 30) begin
        drain_done_valid = 1;
        drain_done.error = jobs[result_list[dones_sent]].drain_error;
        drain_done.tag   = 4'($urandom);
        dones_sent++;
      end

      req_ready   = ($urandom_range(99) < ready_percent);
      wdata_ready = ($urandom_range(99) < ready_percent);

      done_valid  = 0;
      if (done_queue.size() != 0 && cycles >= done_queue[0].due) begin
        automatic done_t d = done_queue.pop_front();
        done_valid = 1;
        done.error = d.error;
        done.tag   = '0;
      end

      if (auto_cons && $urandom_range(3) == 0 && 16'(m_prod - cfg.cring_cons) > 16'(cons_lag))
        cfg.cring_cons = cfg.cring_cons + 16'($urandom_range(
            1, int'(16'(m_prod - cfg.cring_cons))
        ));
    end
  end

  always @(negedge clk) begin
    #0.2;
    if (!rst_n) begin
      check(!req_valid && !wdata_valid && !result_ready && !token_ready && !cpl_done,
            "quiet in reset");
    end else begin
      check(cring_prod == m_prod, "CRING_PROD counts responses");
      // records leave in job order from seq 0 after reset, so the owed seq counts responses
      check(owed_seq == 8'(dones_total), $sformatf(
            "owed seq %0d after %0d responses", owed_seq, dones_total));
      if ((token_valid || result_valid) && 16'(m_write - cfg.cring_cons) >= 16'(1 << cfg.cring_log2))
        full_stalls++;
    end
  end

  task automatic model_reset();
    jobs.delete();
    token_list.delete();
    result_list.delete();
    pulse_expected_index.delete();
    pulse_expected_error.delete();
    pulse_expected_counted.delete();
    next_job = 0;
    next_seq = 0;
    results_sent = 0;
    tokens_sent = 0;
    dones_sent = 0;
    results_taken = 0;
    m_write = 0;
    m_req = 0;
    m_prod = 0;
    inflight = 0;
    dones_total = 0;
    req_new = 1;
  endtask

  task automatic wait_idle();
    int guard = 0;
    while ((next_job < jobs.size() || inflight != 0 || busy) && guard < 50000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 50000, "all records written");
  endtask

  task automatic set_ring(int log2);
    @(negedge clk);
    cfg.cring_log2  = 4'(log2);
    cfg.cring_base  = {24'($urandom), 12'($urandom), 4'd0};
    cfg.cring_cons  = '0;
    cfg.cring_clear = 1'b1;
    @(negedge clk);
    cfg.cring_clear = 1'b0;
    m_write = 0;
    m_req = 0;
    m_prod = 0;
    @(negedge clk);
    check(cring_prod == 0, "clear resets CRING_PROD");
  endtask

  initial begin
    cfg = '0;
    cfg.cring_log2 = 4'd4;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // mixed traffic across many laps and the seq wrap
    set_ring(3);
    make_jobs(700);
    wait_idle();

    // two consecutive failed records
    done_error_percent = 100;
    make_jobs(3);
    wait_idle();
    done_error_percent = 10;

    // full ring, software slow to consume
    set_ring(2);
    cons_lag = 4;
    make_jobs(20);
    repeat (400) @(negedge clk);
    check(m_write == 16'(cfg.cring_cons + 4), "ring full stalls at its size");
    auto_cons = 0;
    cfg.cring_cons = cfg.cring_cons + 2;
    repeat (200) @(negedge clk);
    check(m_write == 16'(cfg.cring_cons + 4), "stall released by CRING_CONS");
    auto_cons = 1;
    cons_lag  = 0;
    wait_idle();

    // CRING_CONS ahead of the write index, far behind it, and ahead of CRING_PROD
    begin
      logic [15:0] c;
      set_ring(2);
      auto_cons = 0;
      make_jobs(16);
      repeat (300) @(negedge clk);
      c = m_write;
      check(c == 16'd4 && m_prod == 16'd4, $sformatf("four records fill four slots (%0d)", c));
      cfg.cring_cons = c + 16'd1;
      repeat (300) @(negedge clk);
      check(m_write == c, $sformatf("CRING_CONS ahead of the write index: full (%0d)", m_write));
      cfg.cring_cons = c - 16'd5;
      repeat (300) @(negedge clk);
      check(m_write == c, $sformatf("CRING_CONS five behind a ring of four: full (%0d)", m_write));
      cfg.cring_cons = c - 16'd3;
      repeat (300) @(negedge clk);
      check(m_write == c + 16'd1, $sformatf("one free slot, one record (%0d)", m_write - c));

      done_latency_min = 200;
      done_latency_max = 220;
      cfg.cring_cons   = m_write;
      repeat (60) @(negedge clk);
      c = m_write;
      check(c == 16'd9 && m_prod == 16'd5, $sformatf(
            "records 5 to 8 unanswered (%0d, %0d)", c, m_prod));
      cfg.cring_cons = c;
      repeat (60) @(negedge clk);
      check(m_write == c + 16'd4 && m_prod == 16'd5, $sformatf(
            "CRING_CONS ahead of CRING_PROD frees four slots (%0d records, CRING_PROD %0d)",
            m_write,
            m_prod
            ));
      for (int guard = 0; guard < 2000 && m_prod != m_write; guard++) @(negedge clk);
      done_latency_min = 1;
      done_latency_max = 30;
      auto_cons = 1;
      wait_idle();
    end

    // fast bus, back to back records
    set_ring(6);
    ready_percent = 100;
    done_latency_max = 60;
    token_percent = 70;
    make_jobs(300);
    wait_idle();
    check(max_inflight >= 2, $sformatf("records in flight (%0d)", max_inflight));

    // long and varied response latency, records issued back to back
    max_inflight = 0;
    token_percent = 100;
    done_latency_min = 20;
    done_latency_max = 120;
    done_error_percent = 10;
    begin
      int first_cycle;
      first_cycle = cycles;
      make_jobs(200);
      wait_idle();
      check(max_inflight >= 6, $sformatf("several records outstanding (%0d)", max_inflight));
      $display("200 records at 20 to 120 cycles of response latency in %0d cycles, %0d in flight",
               cycles - first_cycle, max_inflight);
    end
    done_latency_min = 1;
    done_latency_max = 60;

    // big ring, busy bus, drain errors
    set_ring(12);
    ready_percent = 40;
    token_percent = 20;
    drain_error_percent = 40;
    make_jobs(400);
    wait_idle();

    // reset in the middle of traffic
    traffic_cut = 1;
    for (int k = 0; k < 5; k++) begin
      make_jobs(200);
      repeat ($urandom_range(20, 400)) @(negedge clk);
      #0.5;
      rst_n = 1'b0;
      @(negedge clk);
      model_reset();
      cfg = '0;
      cfg.cring_log2 = 4'd4;
      @(negedge clk);
      #0.5;
      rst_n = 1'b1;
      check(!busy && cring_prod == 0, "empty after reset");
      set_ring($urandom_range(1, 5));
    end
    traffic_cut = 0;
    make_jobs(300);
    wait_idle();

    // The pulse of the last response comes a cycle after busy falls. Wait for it, to avoid
    // ending the run before it is compared.
    for (int guard = 0; guard < 8 && pulse_expected_index.size() != 0; guard++) @(negedge clk);
    check(pulse_expected_index.size() == 0, "a pulse for every response");
    check(consecutive_errors > 0, $sformatf("consecutive failed records (%0d)", consecutive_errors
          ));
    check(full_stalls > 0, $sformatf("ring full stalls (%0d)", full_stalls));
    $display("records %0d, failed %0d, consecutive failures %0d, most in flight %0d", records_seen,
             error_records, consecutive_errors, max_inflight);
    $display("completion: %0d records compared (%0d planned), %0d pulses compared (%0d planned)",
             records_compared, RecordsPlanned, pulses_compared, RecordsPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
