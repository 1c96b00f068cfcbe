`timescale 1ns / 1ps

module tb_load #(
    parameter int LoadContexts = ppl_pkg::DefaultCfg.load_contexts
);

  import ppl_pkg::*;
  import ppl_plan_pkg::*;
  import buffers_ref_pkg::*;

  function automatic ppl_cfg_t load_cfg();
    ppl_cfg_t cfg = DefaultCfg;
    cfg.load_contexts = LoadContexts;
    return cfg;
  endfunction

  localparam ppl_cfg_t LoadCfg = load_cfg();

  localparam int WatchdogCycles = 2000000;
  localparam int ScenariosPlanned = 12;
  localparam int BurstBeats = 16;

  typedef struct {
    int id;
    size_t size;
    int n;
    bit inverse;
    bit fence;
    int stride;
    ppl_err_e error;
    int error_beat;
    int extra_bursts;
    logic [AddrWidth-1:0] src_addr;
    ppl_sample_t samples[];
    int buffer;
    int words_written;
    bit released;
    bit presented;
    longint accepted_at;
    longint claimed_at;
    longint opened_at;
  } job_t;

  typedef struct {
    int id;
    int beats;
    int tag;
    longint ready_cycle;
  } transfer_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                             planned_valid;
  logic                             planned_ready;
  ppl_planned_t                     planned;
  logic                             rd_req_valid;
  logic                             rd_req_ready;
  ppl_dma_req_t                     rd_req;
  logic                             rd_data_valid;
  logic                             rd_data_ready;
  ppl_dma_rdata_t                   rd_data;
  logic                             claim_valid;
  logic                             claim_ready;
  logic           [BufferWidth-1:0] claim_buffer;
  logic                             release_valid;
  logic           [BufferWidth-1:0] release_buffer;
  ppl_port_t                        write;
  logic                             loaded_valid;
  logic                             loaded_ready;
  ppl_loaded_t                      loaded;
  logic                             token_valid;
  logic                             token_ready;
  ppl_result_t                      token;
  logic                             busy;
  logic           [   SeqWidth-1:0] owed_seq;

  ppl_load #(
      .Cfg(LoadCfg)
  ) dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .planned_valid_i (planned_valid),
      .planned_ready_o (planned_ready),
      .planned_i       (planned),
      .owed_seq_i      (owed_seq),
      .rd_req_valid_o  (rd_req_valid),
      .rd_req_ready_i  (rd_req_ready),
      .rd_req_o        (rd_req),
      .rd_data_valid_i (rd_data_valid),
      .rd_data_ready_o (rd_data_ready),
      .rd_data_i       (rd_data),
      .claim_valid_o   (claim_valid),
      .claim_ready_i   (claim_ready),
      .claim_buffer_i  (claim_buffer),
      .release_valid_o (release_valid),
      .release_buffer_o(release_buffer),
      .write_o         (write),
      .loaded_valid_o  (loaded_valid),
      .loaded_ready_i  (loaded_ready),
      .loaded_o        (loaded),
      .token_valid_o   (token_valid),
      .token_ready_i   (token_ready),
      .token_o         (token),
      .busy_o          (busy)
  );

  // models
  job_t jobs[int];
  int to_send[$];
  int order[$];
  int claim_order[$];
  transfer_t transfers[$];
  int addr_to_job[longint];

  ppl_word_t mem[NumBuffers][NumBanks][BankDepth];
  int stamp[NumBuffers][NumBanks][BankDepth];
  int owner[NumBuffers];
  bit free_buffer[NumBuffers];
  longint free_at[NumBuffers];

  // completion: every job leaving the load gets its record response some time later, in order
  int owed_id;
  int completing[$];
  longint completes_at[$];
  int completion_min = 10;
  int completion_max = 60;
  int fence_open_max = 0;
  int fence_request_max = 0;
  int fenced_loads = 0;
  int fenced_tokens_early = 0;

  // current read transfer
  bit beat_active = 1'b0;
  int beat_job;
  int beat_index;
  int beat_total;
  int beat_tag;
  bit sending = 1'b0;
  bit planned_taken = 1'b0;

  // knobs
  int offer_percent = 60;
  int latency_min = 20;
  int latency_max = 120;
  int beat_percent = 85;
  int request_ready_percent = 70;
  int claim_percent = 70;
  int head_ready_percent = 60;
  int hold_min = 20;
  int hold_max = 150;
  bit reset_request = 1'b0;
  int reset_cycles = 0;

  longint cycle = 0;
  int next_id = 1;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int words_checked = 0;
  int jobs_compared = 0;
  int scenario_mark = 0;
  int jobs_planned = 0;
  int words_planned = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  int loaded_count = 0;
  int token_count = 0;
  size_t sizes[$];

  // rate check
  bit rate_check = 1'b0;
  int ready_drops = 0;
  int worst_reserved = 0;
  int worst_rows = 0;
  int worst_words = 0;

  `include "buffers_tb_check.svh"

  function automatic ppl_word_t widen(ppl_sample_t sample, bit inverse);
    ppl_word_t word;
    int q = int'(sample.q);
    word.i = WordWidth'(int'(sample.i));
    word.q = WordWidth'(inverse ? -q : q);
    return word;
  endfunction

  function automatic size_t power_of_two(int log2n);
    return '{p2: log2n, p3: 0, p5: 0};
  endfunction

  // job with samples drawn from a few distributions
  function automatic int new_job(size_t size, ppl_err_e error, int error_beat, int kind);
    job_t job;
    int   n = size_of(size);
    job.id = next_id++;
    job.size = size;
    job.n = n;
    job.inverse = 1'($urandom_range(1));
    job.fence = 1'b0;
    job.stride = ($urandom_range(3) == 0) ? $urandom_range(1, 65535) : 1;
    job.error = error;
    job.error_beat = error_beat;
    job.extra_bursts = $urandom_range(3);
    job.src_addr = (AddrWidth'(job.id) << 24) | AddrWidth'($urandom_range(4095) << 4);
    job.samples = new[n];
    foreach (job.samples[s]) begin
      case (kind)
        0: job.samples[s] = ppl_sample_t'($urandom);
        1:
        job.samples[s] = '{
            q: SampleWidth'($urandom_range(1)) ? 16'sh8000 : 16'sh7fff,
            i: SampleWidth'($urandom_range(1)) ? 16'sh8000 : 16'sh7fff
        };
        2:
        job.samples[s] = '{
            q: 16'(int'($urandom_range(64)) - 32),
            i: 16'(int'($urandom_range(64)) - 32)
        };
        3: job.samples[s] = (s == n - 1) ? '{q: 16'sh8000, i: 16'sh8000} : '0;
        // low three bits clear, so a peak with any of them set is wrong
        default:
        job.samples[s] = '{
            q: 16'(int'($urandom_range(8)) - 4) <<< 3,
            i: 16'(int'($urandom_range(8)) - 4) <<< 3
        };
      endcase
    end
    job.buffer = -1;
    job.words_written = 0;
    job.released = 1'b0;
    job.presented = 1'b0;
    job.accepted_at = -1;
    job.claimed_at = -1;
    job.opened_at = -1;
    jobs[job.id] = job;
    addr_to_job[longint'(job.src_addr)] = job.id;
    to_send.push_back(job.id);
    return job.id;
  endfunction

  function automatic ppl_planned_t planned_of(int id);
    ppl_planned_t p = '0;
    job_t job = jobs[id];
    p.job.seq = SeqWidth'(id);
    p.job.desc_index = RingIndexWidth'(id);
    p.job.tag = TagWidth'(id * 7);
    p.job.p2 = 4'(job.size.p2);
    p.job.p3 = 3'(job.size.p3);
    p.job.p5 = 2'(job.size.p5);
    p.job.inverse = job.inverse;
    p.job.mode = ModeDynamic;
    p.job.src_addr = job.src_addr;
    p.job.dst_addr = AddrWidth'(40'h80_0000_0000 - 40'(id) * 40'h10000);
    p.job.fence = job.fence;
    p.job.src_stride = StrideWidth'(job.stride);
    p.job.dst_stride = 1;
    p.job.error = job.error;
    if (job.error == ErrNone) begin
      p.plan = plan_of(p.job);
    end
    return p;
  endfunction

  function automatic void clear_model();
    foreach (jobs[id]) begin
      if (jobs[id].samples.size() != 0) begin
        jobs[id].samples.delete();
      end
    end
    to_send.delete();
    order.delete();
    claim_order.delete();
    transfers.delete();
    foreach (owner[b]) begin
      owner[b] = -1;
      free_buffer[b] = 1'b1;
      free_at[b] = -1;
    end
    foreach (stamp[b, k, o]) begin
      stamp[b][k][o] = 0;
    end
    beat_active = 1'b0;
    sending = 1'b0;
    planned_taken = 1'b0;
    outstanding = 0;
    completing.delete();
    completes_at.delete();
    owed_id = next_id;
  endfunction

  // stimulus for one cycle
  function automatic void drive();
    int candidates[$];

    if (planned_taken) begin
      planned_valid = 1'b0;
      planned_taken = 1'b0;
    end
    if (!sending) begin
      rd_data_valid = 1'b0;
    end

    if (!planned_valid && to_send.size() != 0 && $urandom_range(99) < offer_percent) begin
      planned_valid = 1'b1;
      planned = planned_of(to_send[0]);
    end

    rd_req_ready = $urandom_range(99) < request_ready_percent;

    while (completing.size() != 0 && cycle >= completes_at[0]) begin
      if (completing[0] == owed_id) owed_id++;
      void'(completing.pop_front());
      void'(completes_at.pop_front());
    end
    if (jobs.exists(owed_id) && jobs[owed_id].opened_at < 0) jobs[owed_id].opened_at = cycle;
    owed_seq = SeqWidth'(owed_id);

    if (!beat_active && transfers.size() != 0 && cycle >= transfers[0].ready_cycle) begin
      transfer_t t = transfers[0];
      job_t job = jobs[t.id];
      beat_active = 1'b1;
      beat_job = t.id;
      beat_index = 0;
      beat_tag = t.tag;
      beat_total = t.beats;
      if (job.error_beat >= 0) begin
        int delivered = (job.error_beat / BurstBeats + 1 + job.extra_bursts) * BurstBeats;
        beat_total = (delivered < t.beats) ? delivered : t.beats;
      end
    end
    if (beat_active && !sending && $urandom_range(99) < beat_percent) begin
      job_t job = jobs[beat_job];
      sending = 1'b1;
      rd_data_valid = 1'b1;
      rd_data.tag = DmaTagWidth'(beat_tag);
      rd_data.last = beat_index == beat_total - 1;
      rd_data.error = 1'b0;
      if (job.error_beat >= 0) begin
        rd_data.error = (beat_index == job.error_beat) ||
            (beat_index > job.error_beat && $urandom_range(1) == 1);
      end
      for (int j = 0; j < BeatSamples; j++) begin
        rd_data.data[32*j+:32] = job.samples[4*beat_index+j];
      end
    end

    foreach (free_buffer[b]) begin
      if (free_buffer[b]) begin
        candidates.push_back(b);
      end
    end
    candidates.shuffle();
    claim_ready  = candidates.size() != 0 && $urandom_range(99) < claim_percent;
    claim_buffer = (candidates.size() != 0) ? BufferWidth'(candidates[0]) : '0;

    loaded_ready = $urandom_range(99) < head_ready_percent;
    token_ready  = $urandom_range(99) < head_ready_percent;
  endfunction

  // words of a job must all be in place when it is first presented
  function automatic void check_loaded_contents(job_t job);
    int n = job.n;
    int sample_of[];
    logic [PeakWidth-1:0] peak = '0;
    load_order(job.size, sample_of);
    if (job.words_written != n) begin
      fail($sformatf("job %0d wrote %0d words, expected %0d", job.id, job.words_written, n));
    end
    for (int t = 0; t < n; t++) begin
      int bank;
      int offset;
      ppl_word_t expected;
      if (sample_of[t] < 0) begin
        fail($sformatf("reference load map of %0d points is not a bijection at %0d", n, t));
        continue;
      end
      expected = widen(job.samples[sample_of[t]], job.inverse);
      storage_place(job.size, t, bank, offset);
      words_checked++;
      if (stamp[job.buffer][bank][offset] != job.id) begin
        fail($sformatf("job %0d index %0d not written before the job was presented", job.id, t));
      end else if (mem[job.buffer][bank][offset] !== expected) begin
        fail($sformatf(
             "job %0d index %0d holds %h, expected %h",
             job.id,
             t,
             mem[job.buffer][bank][offset],
             expected
             ));
      end
      peak |= PeakWidth'(mag(int'(expected.i))) | PeakWidth'(mag(int'(expected.q)));
    end
    if (loaded.peak !== peak) begin
      fail($sformatf("job %0d peak %h, expected %h", job.id, loaded.peak, peak));
    end
  endfunction

  function automatic void observe();
    // head contents on first sight, before this cycle's writes
    if (loaded_valid && order.size() != 0 && !jobs[order[0]].presented) begin
      job_t job = jobs[order[0]];
      jobs[order[0]].presented = 1'b1;
      jobs_compared++;
      if (job.error != ErrNone || job.error_beat >= 0) begin
        fail($sformatf("job %0d presented as loaded, expected a token", job.id));
      end else if (loaded.job.seq != SeqWidth'(job.id) || loaded.buffer != BufferWidth'(job.buffer)) begin
        fail($sformatf(
             "loaded seq %0d buffer %0d, expected job %0d in buffer %0d",
             loaded.job.seq,
             loaded.buffer,
             job.id,
             job.buffer
             ));
      end else begin
        check_loaded_contents(job);
      end
    end

    // buffer writes
    begin
      bit [NumBanks-1:0] banks = '0;
      for (int l = 0; l < NumLanes; l++) begin
        ppl_lane_t lane = write.lanes[l];
        if (lane.valid) begin
          if (owner[write.buffer] < 0) begin
            fail($sformatf("write to buffer %0d, which the load does not own", write.buffer));
          end
          if (banks[lane.bank]) begin
            fail("two write lanes on one bank");
          end
          banks[lane.bank] = 1'b1;
          if (owner[write.buffer] >= 0) begin
            if (stamp[write.buffer][lane.bank][lane.offset] == owner[write.buffer]) begin
              fail($sformatf(
                   "job %0d wrote bank %0d offset %0d twice",
                   owner[write.buffer],
                   lane.bank,
                   lane.offset
                   ));
            end
            jobs[owner[write.buffer]].words_written++;
          end
          mem[write.buffer][lane.bank][lane.offset]   = lane.data;
          stamp[write.buffer][lane.bank][lane.offset] = owner[write.buffer];
        end
      end
    end

    // the bus never waits at full rate
    if (rate_check && rd_data_valid && !rd_data_ready) begin
      ready_drops++;
      fail($sformatf(
           "read data ready low at beat %0d of a %0d-point job during the rate check",
           beat_index,
           jobs[beat_job].n
           ));
    end
    if (int'(dut.reserved_q) > worst_reserved) begin
      worst_reserved = int'(dut.reserved_q);
    end
    if (int'(dut.u_window.count_q) > worst_rows) begin
      worst_rows = int'(dut.u_window.count_q);
    end
    begin
      int words = 0;
      for (int r = 0; r < int'(dut.u_window.count_q); r++) begin
        for (int j = 0; j < BeatSamples; j++) begin
          words += int'(dut.u_window.rows_q[r].lanes[j].valid);
        end
      end
      if (words > worst_words) begin
        worst_words = words;
      end
    end

    // release after a failed load
    if (release_valid) begin
      int id = owner[release_buffer];
      if (id < 0) begin
        fail($sformatf("release of buffer %0d, which the load does not own", release_buffer));
      end else if (jobs[id].error_beat < 0) begin
        fail($sformatf("release of buffer %0d by job %0d without a read error", release_buffer, id
             ));
      end else begin
        jobs[id].released = 1'b1;
        owner[release_buffer] = -1;
        free_buffer[release_buffer] = 1'b1;
      end
    end
  endfunction

  // handshakes that complete at the coming edge
  function automatic void complete_later(int id);
    longint due = cycle + $urandom_range(completion_min, completion_max);
    if (completes_at.size() != 0 && due < completes_at[$]) due = completes_at[$];
    completing.push_back(id);
    completes_at.push_back(due);
  endfunction

  // a fenced job claims and reads only once every earlier record has its response
  function automatic void check_fence();
    if (claim_valid && claim_order.size() != 0) begin
      int id = claim_order[0];
      if (jobs[id].claimed_at < 0) begin
        jobs[id].claimed_at = cycle;
        if (jobs[id].fence) begin
          if (owed_id != id) begin
            fail($sformatf("fenced job %0d claims while job %0d owes its record", id, owed_id));
          end else if (jobs[id].opened_at >= 0 && jobs[id].accepted_at < jobs[id].opened_at) begin
            int wait_cycles = int'(cycle - jobs[id].opened_at);
            if (wait_cycles > fence_open_max) fence_open_max = wait_cycles;
          end
        end
      end
    end
    if (rd_req_valid && addr_to_job.exists(longint'(rd_req.addr))) begin
      int id = addr_to_job[longint'(rd_req.addr)];
      if (jobs[id].fence && owed_id != id) begin
        fail($sformatf("fenced job %0d reads while job %0d owes its record", id, owed_id));
      end
      if (jobs[id].fence && rd_req_ready && jobs[id].opened_at >= 0 &&
          jobs[id].accepted_at < jobs[id].opened_at) begin
        int wait_cycles = int'(cycle - jobs[id].opened_at);
        fenced_loads++;
        if (wait_cycles > fence_request_max) fence_request_max = wait_cycles;
      end
    end
  endfunction

  function automatic void handshakes();
    check_fence();
    if (planned_valid && planned_ready) begin
      jobs[to_send[0]].accepted_at = cycle;
      order.push_back(to_send[0]);
      if (jobs[to_send[0]].error == ErrNone) begin
        claim_order.push_back(to_send[0]);
      end
      void'(to_send.pop_front());
      planned_taken = 1'b1;
    end

    if (claim_valid && claim_ready) begin
      if (claim_order.size() == 0) begin
        fail("claim with no legal job waiting");
      end else begin
        int id = claim_order.pop_front();
        jobs[id].buffer = claim_buffer;
        owner[claim_buffer] = id;
        free_buffer[claim_buffer] = 1'b0;
      end
    end

    if (rd_req_valid && rd_req_ready) begin
      transfer_t t;
      if (!addr_to_job.exists(longint'(rd_req.addr))) begin
        fail($sformatf("read request at unknown address %h", rd_req.addr));
      end else begin
        t.id = addr_to_job[longint'(rd_req.addr)];
        t.beats = int'(rd_req.beats);
        t.tag = int'(rd_req.tag);
        t.ready_cycle = cycle + $urandom_range(latency_min, latency_max);
        if (t.beats != jobs[t.id].n / BeatSamples || jobs[t.id].buffer < 0 ||
            int'(rd_req.stride) != jobs[t.id].stride) begin
          fail($sformatf(
               "read request of job %0d for %0d beats at stride %0d", t.id, t.beats, rd_req.stride
               ));
        end
        if (transfers.size() != 0 && t.ready_cycle < transfers[$].ready_cycle) begin
          t.ready_cycle = transfers[$].ready_cycle;
        end
        transfers.push_back(t);
        outstanding++;
        if (outstanding > max_outstanding) begin
          max_outstanding = outstanding;
        end
      end
    end

    if (rd_data_valid && rd_data_ready) begin
      sending = 1'b0;
      beat_index++;
      if (beat_index == beat_total) begin
        beat_active = 1'b0;
        void'(transfers.pop_front());
        outstanding--;
      end
    end

    if (loaded_valid && loaded_ready) begin
      int id = order.pop_front();
      complete_later(id);
      loaded_count++;
      owner[jobs[id].buffer]   = -1;
      free_at[jobs[id].buffer] = cycle + $urandom_range(hold_min, hold_max);
      jobs[id].samples.delete();
    end

    if (token_valid && token_ready) begin
      if (order.size() == 0) begin
        fail("token with no job outstanding");
      end else begin
        int id = order.pop_front();
        job_t job = jobs[id];
        ppl_err_e expected_error = (job.error != ErrNone) ? job.error : ErrLoad;
        complete_later(id);
        token_count++;
        jobs_compared++;
        if (job.fence && job.error != ErrNone && owed_id != id) begin
          fenced_tokens_early++;
        end
        if (job.error == ErrNone && job.error_beat < 0) begin
          fail($sformatf("job %0d left as a token", id));
        end
        if (token.seq != SeqWidth'(id) || token.desc_index != RingIndexWidth'(id) ||
            token.tag != TagWidth'(id * 7) || token.error != expected_error ||
            token.exponent != 0 || token.peak != 0 || token.sat_count != 0) begin
          fail($sformatf("token %p for job %0d, expected error %0d", token, id, expected_error));
        end
        if (job.error == ErrNone && !job.released) begin
          fail($sformatf("token of job %0d before its buffer was released", id));
        end
        jobs[id].samples.delete();
      end
    end

    foreach (free_at[b]) begin
      if (free_at[b] == cycle) begin
        free_buffer[b] = 1'b1;
        free_at[b] = -1;
      end
    end
  endfunction

  function automatic void idle_inputs();
    planned_valid = 1'b0;
    planned = '0;
    rd_req_ready = 1'b0;
    rd_data_valid = 1'b0;
    rd_data = '0;
    claim_ready = 1'b0;
    claim_buffer = '0;
    loaded_ready = 1'b0;
    token_ready = 1'b0;
    owed_seq = SeqWidth'(owed_id);
  endfunction

  function automatic int new_fenced_job(size_t size, ppl_err_e error, int error_beat);
    int id = new_job(size, error, error_beat, 0);
    jobs[id].fence = 1'b1;
    return id;
  endfunction

  task automatic wait_completed();
    wait_drained();
    wait (completing.size() == 0);
    @(negedge clk_i);
  endtask

  function automatic bit outputs_active();
    return claim_valid || rd_req_valid || loaded_valid || token_valid || release_valid ||
        write.lanes[0].valid || busy;
  endfunction

  `include "buffers_tb_loop.svh"

  task automatic wait_drained();
    wait (to_send.size() == 0 && order.size() == 0);
    repeat (4) @(negedge clk_i);
    if (busy) begin
      fail("load busy with nothing queued");
    end
  endtask

  // a scenario passes only on jobs compared inside it
  task automatic scenario(string name, int start_errors);
    int compared = jobs_compared - scenario_mark;
    scenario_mark = jobs_compared;
    if (errors == start_errors && compared > 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d jobs compared)", name, compared);
    end
  endtask

  function automatic size_t random_size();
    size_t size;
    do begin
      size = sizes[$urandom_range(sizes.size()-1)];
    end while (size_of(
        size
    ) > 1024 && $urandom_range(
        3
    ) != 0);
    return size;
  endfunction

  task automatic set_full_rate();
    latency_min = 100;
    latency_max = 100;
    beat_percent = 100;
    request_ready_percent = 100;
    claim_percent = 100;
    head_ready_percent = 100;
    hold_min = 5;
    hold_max = 5;
  endtask

  task automatic set_random_rate();
    latency_min = 20;
    latency_max = 120;
    beat_percent = 85;
    request_ready_percent = 70;
    claim_percent = 70;
    head_ready_percent = 60;
    hold_min = 20;
    hold_max = 150;
  endtask

  initial begin
    int start;
    reset_cycles = 2;
    legal_sizes(sizes);
    if (sizes.size() != 59) begin
      fail($sformatf("%0d legal sizes, expected 59", sizes.size()));
    end

    // planned counts: every size three times without error, then the directed and random jobs
    // of the later scenarios, of which only the three after the reset are sure to be compared
    jobs_planned = 3 * sizes.size() + 8 + 9 + 6 + 120 + 8 + 2 + 11 + 7 + 4 + 3;
    foreach (sizes[k]) begin
      words_planned += 3 * size_of(sizes[k]);
    end
    wait (rst_ni);

    // every size forward and inverse, with full-scale and edge samples
    start = errors;
    foreach (sizes[k]) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        // a static declaration would run its initializer once, at time zero
        automatic int id = new_job(sizes[k], ErrNone, -1, (k + inverse) % 4);
        jobs[id].inverse = 1'(inverse);
      end
    end
    wait_drained();
    scenario("every size", start);

    // R data every cycle for every size, back to back: the bus must never wait on the window
    start = errors;
    set_full_rate();
    worst_reserved = 0;
    worst_rows = 0;
    worst_words = 0;
    rate_check = 1'b1;
    foreach (sizes[k]) begin
      void'(new_job(sizes[k], ErrNone, -1, k % 5));
    end
    wait_drained();
    rate_check = 1'b0;
    $display(
        "full rate: %0d ready drops, worst %0d rows reserved, %0d rows and %0d words in the window",
        ready_drops, worst_reserved, worst_rows, worst_words);
    scenario("full rate", start);

    // back-to-back small jobs at 100-cycle latency: the second read goes out under the first
    start = errors;
    max_outstanding = 0;
    begin
      longint first_cycle;
      first_cycle = cycle;
      for (int j = 0; j < 8; j++) begin
        void'(new_job(power_of_two(7), ErrNone, -1, 0));
      end
      wait_drained();
      $display("eight 128-point loads in %0d cycles, %0d reads outstanding at most",
               cycle - first_cycle, max_outstanding);
    end
    if (max_outstanding < 2) begin
      fail("the second context never read while the first was receiving");
    end
    scenario("two contexts in flight", start);

    // read errors: first beat, last beat, mid-transfer with further bursts in flight
    start = errors;
    set_random_rate();
    void'(new_job(power_of_two(8), ErrNone, 0, 0));
    void'(new_job(power_of_two(8), ErrNone, 63, 0));
    void'(new_job(power_of_two(10), ErrNone, 37, 0));
    void'(new_job(power_of_two(7), ErrNone, 31, 0));
    void'(new_job(power_of_two(12), ErrNone, 500, 0));
    void'(new_job('{p2: 2, p3: 1, p5: 0}, ErrNone, 2, 0));
    void'(new_job('{p2: 3, p3: 4, p5: 1}, ErrNone, 809, 0));
    void'(new_job('{p2: 2, p3: 6, p5: 0}, ErrNone, 100, 0));
    void'(new_job('{p2: 4, p3: 1, p5: 2}, ErrNone, 0, 0));
    wait_drained();
    scenario("read errors", start);

    // an illegal job right behind a failing one comes out after it
    start = errors;
    void'(new_job(power_of_two(9), ErrNone, 20, 0));
    void'(new_job(power_of_two(7), ErrSize, -1, 0));
    void'(new_job('{p2: 2, p3: 2, p5: 1}, ErrNone, -1, 0));
    void'(new_job(power_of_two(8), ErrAddress, -1, 0));
    void'(new_job('{p2: 3, p3: 1, p5: 1}, ErrNone, 3, 0));
    void'(new_job(power_of_two(7), ErrMode, -1, 0));
    wait_drained();
    scenario("token order", start);

    // random mix
    start = errors;
    for (int j = 0; j < 120; j++) begin
      int pick;
      size_t size;
      pick = $urandom_range(99);
      size = random_size();
      if (pick < 8) begin
        void'(new_fenced_job(size, ($urandom_range(3) == 0) ? ErrStride : ErrNone, -1));
      end else if (pick < 12) begin
        void'(new_job(size, ppl_err_e'($urandom_range(1, 6)), -1, 0));
      end else if (pick < 24) begin
        void'(new_job(size, ErrNone, $urandom_range(size_of(size) / BeatSamples - 1), 0));
      end else begin
        void'(new_job(size, ErrNone, -1, $urandom_range(3)));
      end
    end
    wait_drained();
    scenario("random jobs", start);

    // small jobs at full rate: eight 12-point loads behind 100 cycles of latency
    start = errors;
    set_full_rate();
    begin
      longint first_cycle;
      int first_loaded;
      wait_completed();
      first_cycle  = cycle;
      first_loaded = loaded_count;
      for (int j = 0; j < 8; j++) begin
        void'(new_job('{p2: 2, p3: 1, p5: 0}, ErrNone, -1, 0));
      end
      wait_drained();
      if (loaded_count - first_loaded != 8) begin
        fail("eight 12-point jobs expected as loaded");
      end
      $display("eight 12-point loads in %0d cycles with %0d contexts", cycle - first_cycle,
               LoadContexts);
    end
    scenario("small job rate", start);

    // fence with nothing before it: no delay against an unfenced job
    start = errors;
    begin
      int plain;
      int fenced;
      wait_completed();
      plain = new_job('{p2: 2, p3: 1, p5: 0}, ErrNone, -1, 0);
      wait_completed();
      fenced = new_fenced_job('{p2: 2, p3: 1, p5: 0}, ErrNone, -1);
      wait_completed();
      if (jobs[fenced].claimed_at - jobs[fenced].accepted_at !=
          jobs[plain].claimed_at - jobs[plain].accepted_at) begin
        fail($sformatf(
             "idle fenced job claims %0d cycles after acceptance, unfenced %0d",
             jobs[fenced].claimed_at - jobs[fenced].accepted_at,
             jobs[plain].claimed_at - jobs[plain].accepted_at
             ));
      end
    end
    scenario("fence when idle", start);

    // fence behind running jobs, records slow to complete
    start = errors;
    set_random_rate();
    completion_min = 50;
    completion_max = 400;
    fenced_loads   = 0;
    for (int j = 0; j < 6; j++) begin
      void'(new_job(random_size(), ErrNone, -1, j % 4));
    end
    void'(new_fenced_job(power_of_two(8), ErrNone, -1));
    void'(new_job('{p2: 2, p3: 1, p5: 0}, ErrNone, -1, 0));
    void'(new_fenced_job('{p2: 3, p3: 2, p5: 1}, ErrNone, -1));
    void'(new_fenced_job(power_of_two(7), ErrNone, -1));
    void'(new_job(power_of_two(9), ErrNone, -1, 0));
    wait_completed();
    if (fenced_loads < 2) begin
      fail($sformatf("only %0d fenced jobs waited for earlier records", fenced_loads));
    end
    scenario("fence behind running jobs", start);

    // fence behind failed jobs: check failures and read errors complete without the load
    start = errors;
    void'(new_job(power_of_two(10), ErrNone, -1, 0));
    void'(new_job(power_of_two(7), ErrSize, -1, 0));
    void'(new_job(power_of_two(8), ErrNone, 5, 0));
    void'(new_fenced_job('{p2: 2, p3: 1, p5: 1}, ErrNone, -1));
    void'(new_job(power_of_two(7), ErrAddress, -1, 0));
    void'(new_fenced_job(power_of_two(12), ErrNone, 200));
    void'(new_fenced_job(power_of_two(7), ErrNone, -1));
    wait_completed();
    scenario("fence behind failed jobs", start);

    // a fenced job that failed a check leaves at once, ahead of the earlier records
    start = errors;
    completion_min = 3000;
    completion_max = 3000;
    fenced_tokens_early = 0;
    void'(new_job(power_of_two(8), ErrNone, -1, 0));
    void'(new_fenced_job(power_of_two(7), ErrSchedule, -1));
    void'(new_fenced_job('{p2: 2, p3: 1, p5: 0}, ErrStride, -1));
    void'(new_job(power_of_two(7), ErrNone, -1, 0));
    wait_drained();
    if (fenced_tokens_early != 2) begin
      fail($sformatf(
           "%0d of 2 failed fenced jobs left before the earlier records", fenced_tokens_early));
    end
    wait_completed();
    completion_min = 10;
    completion_max = 60;
    scenario("failed fenced job not held", start);
    $display("fence: at most %0d cycles from the last response to the claim, %0d to the request",
             fence_open_max, fence_request_max);

    // reset with reads in flight, a new job in the first cycle after reset
    start = errors;
    for (int j = 0; j < 6; j++) begin
      void'(new_job((j % 2 == 0) ? power_of_two(9) : '{p2: 3, p3: 3, p5: 0}, ErrNone,
                    (j == 3) ? 10 : -1, 0));
    end
    repeat (400) @(negedge clk_i);
    reset_cycles  = 3;
    reset_request = 1'b1;
    offer_percent = 100;
    wait (!rst_ni);
    void'(new_job(power_of_two(8), ErrNone, -1, 0));
    void'(new_job(power_of_two(7), ErrStride, -1, 0));
    void'(new_job('{p2: 2, p3: 1, p5: 1}, ErrNone, -1, 0));
    wait (rst_ni);
    #1;
    if (!planned_valid) begin
      fail("no job offered in the first cycle after reset");
    end
    offer_percent = 60;
    wait_drained();
    scenario("reset in mid-load", start);

    $display("%0d loaded, %0d tokens", loaded_count, token_count);
    $display(
        "load: %0d scenarios closed (%0d planned), %0d jobs compared (%0d planned), %0d words checked (%0d planned)",
        passed + failed, ScenariosPlanned, jobs_compared, jobs_planned, words_checked,
        words_planned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
