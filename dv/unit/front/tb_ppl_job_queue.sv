module tb_ppl_job_queue;
  import ppl_pkg::*;

  localparam int unsigned MaxCycles = 1_200_000;
  localparam longint AddrLimit = 64'd1 << 40;

  // Planned counts: the directed jobs are 40 in long bursts, 48 single posts, 24 races of 12,
  // 1 to 8 after a doorbell, 13 plus 65,535 overposted and 18 around a dropped fetch. The jobs
  // of a random phase depend on the room in its ring and are planned as they are posted. The
  // cycles of the fixed-length random runs (four small rings, read errors, big ring, final run)
  // are planned as well.
  localparam int DirectedPlanned = 40 + 48 + 24 * 12 + 36 + 13 + 65535 + 18;
  localparam int RandomCyclesPlanned = 4 * 3000 + 6000 + 8000 + 2000;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  ppl_regs_cfg_t cfg;
  logic [15:0] dring_cons;
  logic busy;
  logic req_valid;
  logic req_ready = 1'b0;
  ppl_dma_req_t req;
  logic data_valid = 1'b0;
  logic data_ready;
  ppl_dma_rdata_t data;
  logic job_valid;
  logic job_ready = 1'b0;
  ppl_job_t job;

  always #1 clk = !clk;

  initial #0.2 rst_n = 1'b0;

  ppl_job_queue dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .cfg_i          (cfg),
      .dring_cons_o   (dring_cons),
      .busy_o         (busy),
      .rd_req_valid_o (req_valid),
      .rd_req_ready_i (req_ready),
      .rd_req_o       (req),
      .rd_data_valid_i(data_valid),
      .rd_data_ready_o(data_ready),
      .rd_data_i      (data),
      .job_valid_o    (job_valid),
      .job_ready_i    (job_ready),
      .job_o          (job)
  );

  `include "tb_ppl_check.svh"

  // independent descriptor checks
  function automatic ppl_err_e expected_error(ppl_desc_t d, bit fetch_error);
    longint n = 1;
    longint src_last, dst_last;
    int passes;
    bit ofdm, precoding;
    if (fetch_error) return ErrFetch;
    for (int k = 0; k < d.p2; k++) n *= 2;
    for (int k = 0; k < d.p3; k++) n *= 3;
    for (int k = 0; k < d.p5; k++) n *= 5;
    ofdm = d.p2 >= 7 && d.p2 <= 12 && d.p3 == 0 && d.p5 == 0;
    precoding = d.p2 >= 2 && d.p3 >= 1 && n <= 3240;
    if (!ofdm && !precoding) return ErrSize;
    if (d.mode == ModeReserved) return ErrMode;
    passes = (d.p2 + 2) / 3 + d.p3 + d.p5;
    if (d.mode == ModeFixed) begin
      if (d.schedule_reserved != 0) return ErrSchedule;
      for (int p = passes; p < 8; p++) if (d.schedule[3*p+:3] != 0) return ErrSchedule;
    end
    if (d.src_stride == 0 || d.dst_stride == 0) return ErrStride;
    if (d.src_addr % 16 != 0 || d.dst_addr % 16 != 0) return ErrAddress;
    if (d.src_addr >= AddrLimit || d.dst_addr >= AddrLimit) return ErrAddress;
    src_last = longint'(d.src_addr) + 4 * ((n - 1) * d.src_stride + 1) - 1;
    dst_last = longint'(d.dst_addr) + 4 * ((n - 1) * d.dst_stride + 1) - 1;
    if (src_last >= AddrLimit || dst_last >= AddrLimit) return ErrAddress;
    return ErrNone;
  endfunction

  function automatic longint span_bytes(ppl_desc_t d, bit dst);
    longint n = (64'd1 << d.p2);
    for (int k = 0; k < d.p3; k++) n *= 3;
    for (int k = 0; k < d.p5; k++) n *= 5;
    return 4 * ((n - 1) * (dst ? d.dst_stride : d.src_stride) + 1);
  endfunction

  function automatic ppl_desc_t random_descriptor();
    ppl_desc_t d;
    int kind = $urandom_range(11);
    d = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
    d.p2 = 4'($urandom_range(7, 12));
    d.p3 = '0;
    d.p5 = '0;
    d.mode = ModeDynamic;
    d.fence = 1'b0;
    d.src_stride = 16'd1;
    d.dst_stride = 16'd1;
    d.src_addr = {24'd0, 40'($urandom_range(0, 32'hFFFF_FFFF)) << $urandom_range(0, 7)} & ~64'hF;
    d.dst_addr = {24'd0, 40'($urandom_range(0, 32'hFFFF_FFFF)) << $urandom_range(0, 7)} & ~64'hF;
    case (kind)
      0, 1, 2: ;
      3: begin
        d.p2 = 4'($urandom);
        d.p3 = 3'($urandom_range(0, 7));
        d.p5 = 2'($urandom);
        if ($urandom_range(1)) d.p5 = 0;
      end
      4: d.mode = ppl_mode_e'($urandom);
      5: begin
        d.mode = ModeFixed;
        d.p3 = 3'($urandom_range(0, 3));
        d.p2 = 4'($urandom_range(2, 12));
        d.schedule = 28'($urandom) & ~(28'hFF_FFFF << (3 * $urandom_range(0, 8)));
        if ($urandom_range(2) == 0) d.schedule_reserved = 4'($urandom);
        else d.schedule_reserved = '0;
      end
      6: begin
        if ($urandom_range(1)) d.src_stride = 16'($urandom_range(0, 3));
        else d.dst_stride = 16'($urandom);
      end
      7: begin
        longint span = span_bytes(d, $urandom_range(1));
        longint edge_addr = (AddrLimit - span) & ~64'hF;
        edge_addr += 16 * ($urandom_range(2) - 1);
        if ($urandom_range(1)) d.src_addr = edge_addr;
        else d.dst_addr = edge_addr;
        if ($urandom_range(3) == 0) d.src_addr[63:40] = 24'($urandom);
        if ($urandom_range(3) == 0) d.dst_addr[3:0] = 4'($urandom);
      end
      8: begin
        d.p3 = 3'($urandom_range(1, 6));
        d.p2 = 4'($urandom_range(2, 10));
        d.p5 = 2'($urandom_range(0, 3));
      end
      9: d.fence = 1'b1;
      10: begin
        d.mode = ppl_mode_e'($urandom_range(0, 2));
        d.schedule = 28'($urandom) & ~(28'hFF_FFFF << (3 * ((d.p2 + 2) / 3)));
        d.schedule_reserved = '0;
        d.fence = 1'($urandom);
      end
      default: begin
        d.src_stride = 16'($urandom_range(1, 65535));
        d.dst_stride = 16'($urandom_range(1, 8));
        d.src_addr = {24'd0, 40'($urandom_range(0, 32'h3FFF_FFFF))} & ~64'hF;
        d.dst_addr = {24'd0, 40'($urandom_range(0, 32'h3FFF_FFFF))} & ~64'hF;
        d.fence = 1'($urandom);
      end
    endcase
    return d;
  endfunction

  // ring contents and the software view
  ppl_desc_t ring[int];
  logic [15:0] posted;
  logic [15:0] model_cons;
  logic [15:0] model_fetch;
  logic [7:0] model_seq;
  int reserved;
  int fetches, full_fetches, end_limited, truncated, error_beats, dropped_fetches;
  int dropped_with_job = 0;
  int most_in_flight, feature_jobs;
  int codes_seen[16];

  typedef struct {
    ppl_job_t job;
    bit fetch_error;
  } expect_t;
  expect_t expected[$];

  // fetches accepted by the bus, oldest first
  typedef struct {
    int count;
    int arrived;
    bit discard;
  } fetch_t;
  fetch_t in_flight[$];
  bit pending_discard;

  // software breaks the posting rule on purpose
  bit overposted = 0;

  // counts of the plan by phase, none taken in a phase cut by a reset
  typedef enum int {
    PhaseDirected,
    PhaseRandom,
    PhaseCut
  } phase_e;
  phase_e phase = PhaseDirected;
  int directed_jobs = 0;
  int random_jobs = 0;
  int random_posted = 0;
  int random_cycles = 0;

  function automatic int ring_size();
    return 1 << cfg.dring_log2;
  endfunction

  task automatic post(int count);
    repeat (count) begin
      if (16'(posted - model_cons) >= 16'(ring_size())) break;
      ring[int'(posted)%ring_size()] = random_descriptor();
      posted++;
      if (phase == PhaseRandom) random_posted++;
    end
    cfg.dring_prod = posted;
  endtask

  function automatic ppl_job_t decode(ppl_desc_t d, ppl_err_e error);
    ppl_job_t j;
    j.seq = model_seq;
    j.desc_index = model_cons;
    j.tag = d.tag;
    j.p2 = d.p2;
    j.p3 = d.p3;
    j.p5 = d.p5;
    j.inverse = d.inverse;
    j.mode = d.mode;
    j.fence = d.fence;
    j.src_addr = d.src_addr[39:0];
    j.dst_addr = d.dst_addr[39:0];
    j.src_stride = d.src_stride;
    j.dst_stride = d.dst_stride;
    j.schedule = d.schedule;
    j.error = error;
    return j;
  endfunction

  // DMA read responder
  typedef struct {
    logic [127:0] data;
    bit error;
    bit last;
    int due;
  } beat_t;
  beat_t beats[$];
  int latency_min = 2;
  int latency_max = 40;
  int error_percent = 0;
  int gap_percent = 30;
  int ready_percent = 70;
  int job_ready_percent = 70;
  int cut_keep = 0;
  bit pop_on_drop = 0;
  bit low_error;
  bit low_half;
  logic [127:0] low_data;

  // A fetch issued before an earlier one ended short is read and dropped by the queue, so only
  // the shape of its request is checked.
  task automatic serve(ppl_dma_req_t r, bit discard);
    longint base = longint'(cfg.dring_base);
    int first_slot = int'((longint'(r.addr) - base) / 32);
    int count = r.beats / 2;
    int stop_beat = r.beats;
    int first_bad = -1;
    beat_t list[$];
    for (int b = 0; b < r.beats; b++) begin
      beat_t x;
      ppl_desc_t d = ring.exists(first_slot + b / 2) ? ring[first_slot+b/2] : '0;
      x.data  = (b % 2 == 0) ? d[127:0] : d[255:128];
      x.error = ($urandom_range(99) < error_percent);
      if (x.error) begin
        x.data = {$urandom, $urandom, $urandom, $urandom};
        error_beats++;
        if (first_bad < 0) first_bad = b;
      end
      x.last = 1'b0;
      list.push_back(x);
    end
    // bursts already issued before the error was seen still deliver
    if (first_bad >= 0) begin
      longint a = longint'(r.addr) + 16 * first_bad;
      int burst_end = int'((((a / 256) + 1) * 256 - longint'(r.addr)) / 16);
      int extra = $urandom_range(0, 1) * 16;
      stop_beat = burst_end + extra;
      if (stop_beat > r.beats) stop_beat = r.beats;
      if (stop_beat < r.beats && !discard) truncated++;
    end
    // the next kept fetch ends with an error after cut_keep descriptors
    if (cut_keep > 0 && cut_keep < count && !discard) begin
      list[2*cut_keep-1].error = 1'b1;
      list[2*cut_keep-1].data  = {$urandom, $urandom, $urandom, $urandom};
      error_beats++;
      stop_beat = 2 * cut_keep;
      truncated++;
      cut_keep = 0;
    end
    for (int b = 0; b < stop_beat; b++) begin
      list[b].last = (b == stop_beat - 1);
      list[b].due  = cycles + $urandom_range(latency_min, latency_max);
      if (b > 0 && list[b].due < list[b-1].due) list[b].due = list[b-1].due;
      beats.push_back(list[b]);
    end
    check(count >= 1 && count <= 8 && r.beats % 2 == 0, "fetch of one to eight descriptors");
    check(r.stride == 1, "descriptor fetch at stride 1");
    check((longint'(r.addr) - base) % 32 == 0, "fetch aligned to a slot");
    check(first_slot + count <= ring_size(), "fetch stays inside the ring");
    if (!discard) begin
      check(
          int'(16'(posted - model_fetch)) >= count &&
                (overposted || int'(16'(posted - model_fetch)) <= ring_size()),
          "fetch only of posted descriptors");
      check(first_slot == int'(model_fetch) % ring_size(), $sformatf(
            "fetch starts at the next index (slot %0d, expected %0d)",
            first_slot,
            int'(model_fetch) % ring_size()
            ));
      model_fetch += 16'(count);
    end
    in_flight.push_back('{count, 0, discard});
    if (in_flight.size() > most_in_flight) most_in_flight = in_flight.size();
    fetches++;
    if (count == 8) full_fetches++;
    if (first_slot + count == ring_size() && 16'(posted - model_fetch) > 0) end_limited++;
  endtask

  bit beat_taken, job_taken, req_taken;
  bit req_before = 0;
  int requests = 0;
  int last_request_cycle = 0;
  int jobs_taken = 0;

  // request rises, stamped with the edge that raised them
  always @(posedge clk) begin
    #0.1;
    if (rst_n && req_valid && !req_before) begin
      requests++;
      last_request_cycle = cycles;
    end
    req_before = req_valid;
  end

  always @(posedge clk) begin
    count_cycle();
    beat_taken = data_valid && data_ready;
    job_taken  = job_valid && job_ready;
    req_taken  = req_valid && req_ready;
    if (rst_n) begin
      if (req_valid && !$past(req_valid))
        check(cfg.enable || $past(cfg.enable), "fetch only while enabled");

      // beats first, because a short fetch also drops a request that is still waiting
      if (beat_taken) begin
        void'(beats.pop_front());
        check(in_flight.size() != 0, "beat without a fetch");
        if (!low_half) begin
          low_data  = data.data;
          low_error = data.error;
          low_half  = 1;
        end else begin
          low_half = 0;
          if (in_flight.size() != 0 && !in_flight[0].discard) begin
            automatic ppl_desc_t d = {data.data, low_data};
            automatic bit fe = low_error || data.error;
            expected.push_back('{decode(d, expected_error(d, fe)), fe});
            model_cons++;
            model_seq++;
            in_flight[0].arrived++;
          end
        end
        if (data.last) begin
          check(!low_half, "whole descriptors in a fetch");
          low_half = 0;
          if (in_flight.size() != 0) begin
            automatic fetch_t f = in_flight.pop_front();
            reserved -= f.count - f.arrived;
            if (f.discard) begin
              dropped_fetches++;
              if (job_taken) dropped_with_job++;
            end else if (f.arrived < f.count) begin
              model_fetch = model_cons;
              foreach (in_flight[k]) in_flight[k].discard = 1;
              if (req_valid) pending_discard = 1;
            end
          end
        end
      end

      if (req_taken) begin
        serve(req, pending_discard);
        pending_discard = 0;
        reserved += req.beats / 2;
        check(reserved <= 8, "room reserved for every fetched descriptor");
      end

      if (job_taken) begin
        check(expected.size() != 0, "job without a descriptor");
        if (expected.size() != 0) begin
          automatic expect_t e = expected.pop_front();
          codes_seen[job.error]++;
          if (e.fetch_error) begin
            check(
                job.error == ErrFetch && job.tag == '0 && job.seq == e.job.seq &&
                      job.desc_index == e.job.desc_index,
                $sformatf(
                "fetch error job %0d: code %0d tag %h", e.job.desc_index, job.error, job.tag));
          end else begin
            check(job == e.job, $sformatf(
                  "job %0d code %0d expected %0d", e.job.desc_index, job.error, e.job.error));
            if (e.job.error == ErrNone &&
                (e.job.fence || e.job.mode != ModeDynamic || e.job.src_stride != 1 ||
                 e.job.dst_stride != 1))
              feature_jobs++;
          end
          if (phase == PhaseDirected) directed_jobs++;
          if (phase == PhaseRandom) random_jobs++;
        end
        reserved--;
        jobs_taken++;
      end
    end
  end

  // responder drive
  initial begin
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        data_valid = 1'b0;
        req_ready  = 1'b0;
        beats.delete();
        continue;
      end
      req_ready = ($urandom_range(99) < ready_percent);
      if (beat_taken || !data_valid) begin
        data_valid = 1'b0;
        if (beats.size() != 0 && cycles >= beats[0].due && $urandom_range(99) >= gap_percent) begin
          data_valid = 1'b1;
          data.data  = beats[0].data;
          data.error = beats[0].error;
          data.last  = beats[0].last;
          data.tag   = '0;
        end
      end
      job_ready = ($urandom_range(99) < job_ready_percent);
      if (pop_on_drop && data_valid && data.last && in_flight.size() != 0 && in_flight[0].discard)
        job_ready = 1'b1;
    end
  end

  always @(negedge clk) begin
    #0.2;
    if (!rst_n) begin
      check(!req_valid && !data_ready && !job_valid, "quiet in reset");
    end else begin
      check(dring_cons == model_cons, $sformatf(
            "DRING_CONS %0d follows arrivals %0d", dring_cons, model_cons));
    end
  end

  task automatic model_reset();
    expected.delete();
    ring.delete();
    in_flight.delete();
    pending_discard = 0;
    posted = '0;
    model_cons = '0;
    model_fetch = '0;
    model_seq = '0;
    reserved = 0;
    low_half = 0;
  endtask

  task automatic wait_drained();
    int guard = 0;
    while ((posted != model_cons || expected.size() != 0 || in_flight.size() != 0 || busy) &&
           guard < 60000) begin
      @(negedge clk);
      guard++;
    end
    check(guard < 60000, "queue drains");
  endtask

  task automatic setup_ring(int log2);
    cfg.enable = 1'b0;
    @(negedge clk);
    cfg.dring_log2  = 4'(log2);
    cfg.dring_base  = {24'($urandom), 11'($urandom), 5'd0};
    cfg.dring_prod  = '0;
    cfg.dring_clear = 1'b1;
    @(negedge clk);
    cfg.dring_clear = 1'b0;
    posted = '0;
    model_cons = '0;
    model_fetch = '0;
    ring.delete();
    @(negedge clk);
    check(dring_cons == 0, "clear resets DRING_CONS");
    cfg.enable = 1'b1;
  endtask

  task automatic run(int cycles_to_run, int post_percent, bit planned = 1);
    repeat (cycles_to_run) begin
      @(negedge clk);
      if ($urandom_range(99) < post_percent) post($urandom_range(1, 12));
      if (planned && phase == PhaseRandom) random_cycles++;
    end
  endtask

  initial begin
    cfg = '0;
    cfg.dring_log2 = 4'd4;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // bursts from an empty queue
    setup_ring(6);
    ready_percent = 100;
    job_ready_percent = 70;
    gap_percent = 0;
    latency_min = 100;
    latency_max = 100;
    post(40);
    run(600, 0);
    wait_drained();
    check(full_fetches >= 1 && fetches <= 7, $sformatf(
          "40 descriptors in long bursts (%0d fetches, %0d of eight)", fetches, full_fetches));

    // software posting one descriptor at a time keeps two fetches on the bus
    begin
      int first_cycle;
      int first_cons;
      first_cycle = cycles;
      first_cons = int'(model_cons);
      most_in_flight = 0;
      job_ready_percent = 100;
      for (int k = 0; k < 48; k++) begin
        post(1);
        run(20, 0);
      end
      wait_drained();
      check(most_in_flight >= 2, $sformatf("two fetches outstanding (%0d)", most_in_flight));
      $display("single posts: %0d descriptors in %0d cycles, %0d fetches outstanding at most",
               int'(model_cons) - first_cons, cycles - first_cycle, most_in_flight);
      job_ready_percent = 70;
    end

    // small rings with wrap and backpressure
    phase = PhaseRandom;
    ready_percent = 60;
    gap_percent = 30;
    latency_min = 2;
    latency_max = 40;
    for (int log2 = 1; log2 <= 4; log2++) begin
      wait_drained();
      setup_ring(log2);
      run(3000, 20);
    end
    wait_drained();
    check(end_limited > 0, $sformatf("fetches stopped at the ring end (%0d)", end_limited));

    // read errors, with and without truncated fetches, two fetches in flight
    setup_ring(5);
    error_percent = 8;
    latency_min = 20;
    latency_max = 60;
    job_ready_percent = 100;
    run(6000, 30);
    error_percent = 0;
    latency_min = 2;
    latency_max = 40;
    job_ready_percent = 70;
    wait_drained();
    check(truncated > 0, $sformatf("fetches cut short by an error (%0d)", truncated));
    check(dropped_fetches > 0, $sformatf("fetches dropped behind a short one (%0d)", dropped_fetches
          ));

    // enable toggling
    setup_ring(7);
    for (int k = 0; k < 40; k++) begin
      run($urandom_range(10, 100), 40, 0);
      cfg.enable = !cfg.enable;
    end
    cfg.enable = 1'b1;
    wait_drained();
    phase = PhaseDirected;

    // ENABLE cleared in the cycle of a fetch decision
    begin
      int raced = 0;
      ready_percent = 100;
      gap_percent = 0;
      latency_min = 2;
      latency_max = 10;
      job_ready_percent = 100;
      for (int run = 0; run < 24; run++) begin
        int hold, requests_before, stop_cycle;
        bit same_cycle;
        logic [15:0] fetched;
        hold = run / 2;
        ready_percent = run[0] ? 100 : 30;
        setup_ring(4);
        cfg.enable = 1'b0;
        post(12);
        repeat (5) @(negedge clk);
        requests_before = requests;
        cfg.enable = 1'b1;
        repeat (hold) @(negedge clk);
        cfg.enable = 1'b0;
        stop_cycle = cycles;
        same_cycle = requests != requests_before && last_request_cycle == stop_cycle;
        if (same_cycle) raced++;
        repeat (150) @(negedge clk);
        check(requests == requests_before || last_request_cycle <= stop_cycle, $sformatf(
              "no fetch decided after ENABLE cleared (hold %0d)", hold));
        check(in_flight.size() == 0 && expected.size() == 0 && !busy, $sformatf(
              "fetched descriptors run out while disabled (hold %0d)", hold));
        fetched = model_fetch;
        check(dring_cons == fetched && model_cons == fetched, $sformatf(
              "DRING_CONS %0d counts the fetch of the last cycle (%0d)", dring_cons, fetched));
        if (same_cycle)
          check(fetched != 0, $sformatf("fetch decided with the clear is issued (hold %0d)", hold));
        cfg.enable = 1'b1;
        wait_drained();
      end
      check(raced > 0, $sformatf("ENABLE cleared in the cycle of a fetch decision (%0d)", raced));
      $display("ENABLE cleared in the cycle of a fetch decision in %0d of 24 runs", raced);
    end

    // the first fetch decision that sees a new DRING_PROD
    setup_ring(4);
    repeat (20) @(negedge clk);
    for (int k = 0; k < 8; k++) begin
      int requests_before, write_cycle;
      requests_before = requests;
      write_cycle = cycles;
      post(1 + k);
      for (int step = 0; step < 8 && requests == requests_before; step++) @(negedge clk);
      check(requests != requests_before && cycles == write_cycle + 3, $sformatf(
            "DRING_PROD used from the second cycle after the write (request %0d cycles after)",
            cycles - write_cycle
            ));
      wait_drained();
      repeat (5) @(negedge clk);
    end

    // DRING_PROD more than the ring size ahead, then behind the fetch index
    begin
      int requests_before, jobs_before;
      setup_ring(3);
      cfg.enable = 1'b0;
      for (int k = 0; k < 8; k++) ring[k] = random_descriptor();
      overposted = 1;
      posted = 16'd13;
      cfg.dring_prod = posted;
      cfg.enable = 1'b1;
      wait_drained();
      check(model_cons == 16'd13 && dring_cons == 16'd13, $sformatf(
            "13 descriptors from 8 slots (%0d)", dring_cons));
      posted = 16'd12;
      jobs_before = jobs_taken;
      cfg.dring_prod = posted;
      for (int guard = 0; guard < 400_000 && (model_cons != posted || busy); guard++) begin
        @(negedge clk);
      end
      check(jobs_taken - jobs_before == 65535 && dring_cons == 16'd12 && expected.size() == 0,
            $sformatf(
            "DRING_PROD behind the fetch index posts 65,535 descriptors (%0d, DRING_CONS %0d)",
            jobs_taken - jobs_before,
            dring_cons
            ));
      requests_before = requests;
      repeat (200) @(negedge clk);
      check(requests == requests_before && dring_cons == 16'd12, "fetch stops at DRING_PROD");
      overposted = 0;
    end

    // A fetch dropped behind a short one ends in the cycle a job leaves. Jobs are held back
    // until its last beat, so the credits of both come back in one cycle.
    begin
      int dropped_before;
      setup_ring(4);
      ready_percent = 100;
      gap_percent = 0;
      latency_min = 30;
      latency_max = 30;
      job_ready_percent = 0;
      dropped_before = dropped_with_job;
      cut_keep = 2;
      pop_on_drop = 1;
      post(3);
      run(8, 0);
      post(3);
      run(80, 0);
      pop_on_drop = 0;
      check(cut_keep == 0 && dropped_with_job == dropped_before + 1, $sformatf(
            "dropped fetch ends as a job leaves (%0d)", dropped_with_job - dropped_before));
      job_ready_percent = 100;
      wait_drained();

      // every credit is back, so a held queue fetches eight
      job_ready_percent = 0;
      latency_min = 2;
      latency_max = 10;
      repeat (2) @(negedge clk);
      post(12);
      run(100, 0);
      check(reserved == 8 && in_flight.size() == 0, $sformatf(
            "all eight credits back after the dropped fetch (%0d)", reserved));
      job_ready_percent = 100;
      wait_drained();
    end
    ready_percent = 60;
    gap_percent = 30;
    latency_min = 2;
    latency_max = 40;
    job_ready_percent = 70;

    // big ring, slow consumer
    phase = PhaseRandom;
    setup_ring(12);
    job_ready_percent = 15;
    error_percent = 2;
    run(8000, 3);
    error_percent = 0;
    job_ready_percent = 70;
    wait_drained();

    // reset in the middle of traffic
    phase = PhaseCut;
    for (int k = 0; k < 5; k++) begin
      setup_ring($urandom_range(2, 8));
      error_percent = 3;
      run($urandom_range(50, 800), 50);
      #0.5;
      rst_n = 1'b0;
      @(negedge clk);
      model_reset();
      cfg = '0;
      cfg.dring_log2 = 4'd4;
      @(negedge clk);
      #0.5;
      rst_n = 1'b1;
      check(!busy && dring_cons == 0, "empty after reset");
    end
    error_percent = 0;
    setup_ring(3);
    phase = PhaseRandom;
    run(2000, 30);
    wait_drained();

    for (int c = 0; c < 16; c++) begin
      if (c inside {0, 1, 2, 3, 4, 5, 6})
        check(codes_seen[c] > 0, $sformatf("code %0d seen (%0d)", c, codes_seen[c]));
      else check(codes_seen[c] == 0, $sformatf("code %0d never given (%0d)", c, codes_seen[c]));
    end
    check(feature_jobs > 0, $sformatf("fence, strides and static modes pass (%0d)", feature_jobs));
    $display(
        "fetches %0d, of eight %0d, at ring end %0d, cut short %0d, dropped %0d, error beats %0d",
        fetches, full_fetches, end_limited, truncated, dropped_fetches, error_beats);
    $display("codes 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d, legal jobs with new features %0d",
             codes_seen[0], codes_seen[1], codes_seen[2], codes_seen[3], codes_seen[4],
             codes_seen[5], codes_seen[6], feature_jobs);
    $display(
        "job queue: %0d directed jobs compared (%0d planned), %0d random jobs compared (%0d planned), %0d random cycles run (%0d planned)",
        directed_jobs, DirectedPlanned, random_jobs, random_posted, random_cycles,
        RandomCyclesPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
