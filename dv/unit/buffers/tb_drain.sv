`timescale 1ns / 1ps

module tb_drain;

  import ppl_pkg::*;
  import ppl_plan_pkg::*;
  import drain_ref_pkg::*;

  localparam int WatchdogCycles = 3000000;
  localparam int FullScale = 1 << (WordWidth - 1);
  // idle cycles allowed between the first and last beat of a job while W is always ready
  localparam int PowerOfTwoIdleLimit = 0;
  localparam int PrecodingIdleLimit = 12;
  // idle cycles allowed between the jobs of a back-to-back stream while W is always ready
  localparam int SmallGapLimit = 3;
  localparam int LargeGapLimit = 3;
  // the compute stage always keeps one of the four buffers
  localparam int DrainBuffers = NumBuffers - 1;
  localparam int NumClasses = 3;
  localparam int ScenariosPlanned = 9;
  localparam int HoldsPlanned = 1;

  typedef enum {
    DataRandom,
    DataFullScale,
    DataSmall,
    DataZero,
    DataInverseCorner,
    DataTies
  } data_e;

  // one job with its words by storage index, its expected output and its progress
  class job_c;
    int id;
    size_t size;
    bit inverse;
    ppl_mode_e mode;
    int out_shift;
    int exponent;
    int i_max;
    int i_min;
    int q_max;
    int q_min;
    int sat_count;
    bit consistent;
    int buffer;
    logic [AddrWidth-1:0] dst_addr;
    logic [StrideWidth-1:0] dst_stride;
    ppl_word_t words[];

    ppl_sample_t expected_samples[];
    int expected_peak;
    int expected_sat;
    bit sat_held;
    int expected_exponent;

    bit request_seen;
    int beats_seen;
    int words_read;
    int read_count[];
    longint last_read_cycle;
    bit released;
    bit result_checked;
    longint accept_cycle;
    longint first_beat_cycle;
    longint last_beat_cycle;
    int idle_between_beats;
  endclass

  typedef struct {
    longint cycle;
    logic [NumLanes-1:0] valid;
    ppl_word_t data[NumLanes];
  } rdata_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                             computed_valid;
  logic                             computed_ready;
  ppl_computed_t                    computed;
  ppl_port_t                        read;
  ppl_rdata_t                       rdata;
  logic                             release_valid;
  logic           [BufferWidth-1:0] release_buffer;
  logic                             wr_req_valid;
  logic                             wr_req_ready;
  ppl_dma_req_t                     wr_req;
  logic                             wr_data_valid;
  logic                             wr_data_ready;
  ppl_dma_wdata_t                   wr_data;
  logic                             result_valid;
  logic                             result_ready;
  ppl_result_t                      result;
  logic                             busy;

  ppl_drain dut (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .computed_valid_i(computed_valid),
      .computed_ready_o(computed_ready),
      .computed_i      (computed),
      .read_o          (read),
      .rdata_i         (rdata),
      .release_valid_o (release_valid),
      .release_buffer_o(release_buffer),
      .wr_req_valid_o  (wr_req_valid),
      .wr_req_ready_i  (wr_req_ready),
      .wr_req_o        (wr_req),
      .wr_data_valid_o (wr_data_valid),
      .wr_data_ready_i (wr_data_ready),
      .wr_data_o       (wr_data),
      .result_valid_o  (result_valid),
      .result_ready_i  (result_ready),
      .result_o        (result),
      .busy_o          (busy)
  );

  // models
  job_c queue[$];
  job_c inflight[$];
  job_c offered;
  job_c last_done;
  ppl_word_t mem[NumBuffers][NumBanks][BankDepth];
  int owner[NumBuffers][NumBanks][BankDepth];
  rdata_t returns[$];

  // rate figures per size class
  bit rate_check = 1'b0;
  int rate_jobs[NumClasses];
  int worst_idle[NumClasses];
  int worst_startup[NumClasses];
  longint total_cycles[NumClasses];
  string class_name[NumClasses] = '{"2^a", "2^a*3^b", "2^a*3^b*5^c"};

  // gaps between the jobs of a stream
  bit gap_check = 1'b0;
  int gap_limit = 0;
  int gap_jobs = 0;
  int gap_worst = 0;
  longint gap_total = 0;
  longint previous_last_beat = -1;

  // knobs
  int offer_percent = 70;
  int request_ready_percent = 60;
  int data_ready_percent = 60;
  int result_ready_percent = 60;
  bit serial = 1'b0;
  bit computed_taken = 1'b0;
  bit reset_request = 1'b0;
  int reset_cycles = 0;

  longint cycle = 0;
  int next_id = 1;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int samples_checked = 0;
  int results_compared = 0;
  int holds_compared = 0;
  int scenario_mark = 0;
  int results_planned = 0;
  int samples_planned = 0;
  int jobs_done = 0;
  int sat_jobs = 0;
  int sat_holds = 0;
  int most_in_flight = 0;
  size_t sizes[$];

  `include "buffers_tb_check.svh"

  function automatic int beats_of(job_c job);
    return job.size.n / BeatSamples;
  endfunction

  function automatic int class_of(size_t size);
    if (size.p3 == 0) begin
      return 0;
    end
    return (size.p5 == 0) ? 1 : 2;
  endfunction

  function automatic int random_word(data_e kind);
    case (kind)
      DataFullScale: begin
        case ($urandom_range(
            3
        ))
          0: return -FullScale;
          1: return FullScale - 1;
          default: return int'($urandom_range(2 * FullScale - 1)) - FullScale;
        endcase
      end
      DataSmall: return int'($urandom_range(127)) - 64;
      DataZero: return int'($urandom_range(1)) - 1;
      DataInverseCorner: return int'($urandom_range(63)) - 32;
      DataTies: return (int'($urandom_range(2047)) - 1024) * 8 + 4;
      default: return int'($urandom_range(2 * FullScale - 1)) - FullScale;
    endcase
  endfunction

  function automatic void new_job(int n, data_e kind, ppl_mode_e mode, bit inverse,
                                  bit consistent_range);
    job_c job = new();
    int extent[4] = '{-FullScale, FullScale - 1, -FullScale, FullScale - 1};
    job.id = next_id++;
    job.size = size_of(n);
    job.inverse = inverse;
    job.mode = mode;
    job.out_shift = $urandom_range(15);
    job.exponent = int'($urandom_range(90)) - 30;
    job.sat_count = ($urandom_range(3) == 0) ? 65535 - $urandom_range(20) : $urandom_range(1000);
    job.buffer = -1;
    job.dst_addr = AddrWidth'({$urandom_range(255), 24'h0} + (job.id << 16));
    job.dst_stride = StrideWidth'($urandom_range(1, 9));
    job.words = new[n];
    foreach (job.words[t]) begin
      job.words[t].i = WordWidth'(random_word(kind));
      job.words[t].q = WordWidth'(random_word(kind));
      if (kind == DataInverseCorner && t == n - 1) begin
        job.words[t].q = WordWidth'(-32768);
      end
      if (consistent_range || t < n / 8) begin
        extent[0] = (int'(job.words[t].i) > extent[0]) ? int'(job.words[t].i) : extent[0];
        extent[1] = (int'(job.words[t].i) < extent[1]) ? int'(job.words[t].i) : extent[1];
        extent[2] = (int'(job.words[t].q) > extent[2]) ? int'(job.words[t].q) : extent[2];
        extent[3] = (int'(job.words[t].q) < extent[3]) ? int'(job.words[t].q) : extent[3];
      end
    end
    job.consistent = consistent_range;
    job.i_max = extent[0];
    job.i_min = extent[1];
    job.q_max = extent[2];
    job.q_min = extent[3];
    if (!consistent_range) begin
      job.i_max = job.i_max >>> $urandom_range(8);
      job.i_min = job.i_min >>> $urandom_range(8);
    end
    queue.push_back(job);
  endfunction

  function automatic ppl_computed_t computed_of(job_c job);
    ppl_computed_t c = '0;
    c.job.seq = SeqWidth'(job.id);
    c.job.desc_index = RingIndexWidth'(job.id + 1000);
    c.job.tag = TagWidth'(job.id * 3);
    c.job.p2 = 4'(job.size.p2);
    c.job.p3 = 3'(job.size.p3);
    c.job.p5 = 2'(job.size.p5);
    c.job.inverse = job.inverse;
    c.job.mode = job.mode;
    c.job.schedule = ScheduleWidth'(job.out_shift) << 24;
    c.job.dst_addr = job.dst_addr;
    c.job.dst_stride = job.dst_stride;
    c.job.src_stride = 1;
    c.plan = plan_of(c.job);
    c.buffer = BufferWidth'(job.buffer);
    c.exponent = ExpWidth'(job.exponent);
    c.range.i_max = WordWidth'(job.i_max);
    c.range.i_min = WordWidth'(job.i_min);
    c.range.q_max = WordWidth'(job.q_max);
    c.range.q_min = WordWidth'(job.q_min);
    c.sat_count = SatWidth'(job.sat_count);
    return c;
  endfunction

  // output rule of the specification, sample k from the word at its Chinese remainder index
  function automatic void expect_job(job_c job);
    int n = job.size.n;
    longint q_high = job.inverse ? -longint'(job.q_min) : longint'(job.q_max);
    longint q_low = job.inverse ? -longint'(job.q_max) : longint'(job.q_min);
    longint high = (longint'(job.i_max) > q_high) ? longint'(job.i_max) : q_high;
    longint low = (longint'(job.i_min) < q_low) ? longint'(job.i_min) : q_low;
    int s = output_shift(job.mode, high, low, job.out_shift);
    int events = 0;
    job.expected_samples = new[n];
    job.expected_peak = 0;
    for (int k = 0; k < n; k++) begin
      ppl_word_t word = job.words[output_index(job.size, k)];
      longint i = longint'(int'(word.i));
      longint q = longint'(int'(word.q));
      int out_i;
      int out_q;
      if (job.inverse) begin
        q = -q;
      end
      out_i = saturate16(shift(i, s), events);
      out_q = saturate16(shift(q, s), events);
      job.expected_samples[k].i = SampleWidth'(out_i);
      job.expected_samples[k].q = SampleWidth'(out_q);
      if ((out_i < 0 ? -out_i : out_i) > job.expected_peak) begin
        job.expected_peak = out_i < 0 ? -out_i : out_i;
      end
      if ((out_q < 0 ? -out_q : out_q) > job.expected_peak) begin
        job.expected_peak = out_q < 0 ? -out_q : out_q;
      end
    end
    job.expected_sat = job.sat_count + events;
    job.sat_held = job.expected_sat > 65535;
    if (job.sat_held) begin
      job.expected_sat = 65535;
      sat_holds++;
    end
    job.expected_exponent = job.exponent + s;
    if (events != 0) begin
      sat_jobs++;
      if (job.mode == ModeDynamic && job.consistent) begin
        fail($sformatf("model of job %0d saturates in dynamic mode with a true range", job.id));
      end
    end
  endfunction

  // pool contents by the bank rule, with the storage index each location holds
  function automatic void place_job(job_c job);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int offset = 0; offset < BankDepth; offset++) begin
        owner[job.buffer][bank][offset] = -1;
      end
    end
    for (int t = 0; t < job.size.n; t++) begin
      int bank;
      int offset;
      bank_place(job.size, t, bank, offset);
      if (owner[job.buffer][bank][offset] != -1) begin
        fail($sformatf(
             "bank rule places indices %0d and %0d of %0d points together",
             owner[job.buffer][bank][offset],
             t,
             job.size.n
             ));
      end
      mem[job.buffer][bank][offset]   = job.words[t];
      owner[job.buffer][bank][offset] = t;
    end
  endfunction

  function automatic void clear_model();
    queue.delete();
    inflight.delete();
    returns.delete();
    offered = null;
    computed_taken = 1'b0;
  endfunction

  function automatic bit read_valid();
    for (int l = 0; l < NumLanes; l++) begin
      if (read.lanes[l].valid) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void idle_inputs();
    computed_valid = 1'b0;
    computed = '0;
    rdata = '0;
    wr_req_ready = 1'b0;
    wr_data_ready = 1'b0;
    result_ready = 1'b0;
  endfunction

  // a buffer that no accepted job still holds, or -1 while the drain holds its share
  function automatic int free_buffer();
    bit [NumBuffers-1:0] held = '0;
    int choices[$];
    foreach (inflight[j]) begin
      if (!inflight[j].released) begin
        held[inflight[j].buffer] = 1'b1;
      end
    end
    if ($countones(held) >= DrainBuffers) begin
      return -1;
    end
    for (int b = 0; b < NumBuffers; b++) begin
      if (!held[b]) begin
        choices.push_back(b);
      end
    end
    return choices[$urandom_range(choices.size()-1)];
  endfunction

  function automatic void drive();
    if (computed_taken) begin
      computed_valid = 1'b0;
      computed_taken = 1'b0;
    end
    if (!computed_valid && queue.size() != 0 && (!serial || inflight.size() == 0) && $urandom_range(
            99
        ) < offer_percent) begin
      int buffer = free_buffer();
      if (buffer >= 0) begin
        offered = queue.pop_front();
        offered.buffer = buffer;
        place_job(offered);
        computed_valid = 1'b1;
        computed = computed_of(offered);
      end
    end

    rdata = '0;
    if (returns.size() != 0 && returns[0].cycle == cycle) begin
      rdata_t r = returns.pop_front();
      rdata.valid = r.valid;
      for (int l = 0; l < NumLanes; l++) begin
        rdata.data[l] = r.valid[l] ? r.data[l] : ppl_word_t'({$urandom, $urandom});
      end
    end else begin
      for (int l = 0; l < NumLanes; l++) begin
        rdata.data[l] = ppl_word_t'({$urandom, $urandom});
      end
    end

    wr_req_ready  = $urandom_range(99) < request_ready_percent;
    wr_data_ready = $urandom_range(99) < data_ready_percent;
    result_ready  = $urandom_range(99) < result_ready_percent;
  endfunction

  // reads: one unreleased job at a time in job order, distinct banks, every storage index once
  function automatic void observe_reads();
    rdata_t r;
    bit [NumBanks-1:0] banks = '0;
    job_c job = null;
    r.cycle = cycle + PoolReadLatency;
    r.valid = '0;
    foreach (inflight[j]) begin
      if (!inflight[j].released && inflight[j].buffer == int'(read.buffer)) begin
        job = inflight[j];
        break;
      end
      if (inflight[j].words_read != inflight[j].size.n) begin
        fail($sformatf(
             "read of buffer %0d before job %0d has read all its words", read.buffer, inflight[j].id
             ));
        break;
      end
    end
    if (job == null) begin
      fail($sformatf("read of buffer %0d, which no unreleased job owns", read.buffer));
    end
    for (int l = 0; l < NumLanes; l++) begin
      if (read.lanes[l].valid) begin
        int t = owner[read.buffer][read.lanes[l].bank][read.lanes[l].offset];
        if (banks[read.lanes[l].bank]) begin
          fail("two read lanes on one bank");
        end
        banks[read.lanes[l].bank] = 1'b1;
        r.valid[l] = 1'b1;
        r.data[l] = mem[read.buffer][read.lanes[l].bank][read.lanes[l].offset];
        if (t < 0) begin
          fail($sformatf(
               "read of bank %0d offset %0d, which holds no word of the job",
               read.lanes[l].bank,
               read.lanes[l].offset
               ));
        end else if (job != null && t < job.read_count.size()) begin
          job.read_count[t]++;
          if (job.read_count[t] > 1) begin
            fail($sformatf("job %0d storage index %0d read twice", job.id, t));
          end
        end
        if (job != null) begin
          job.words_read++;
        end
      end
    end
    if (job != null) begin
      job.last_read_cycle = cycle;
    end
    returns.push_back(r);
  endfunction

  // buffers come back in job order once their last read has returned
  function automatic void observe_release();
    job_c job = null;
    foreach (inflight[j]) begin
      if (!inflight[j].released) begin
        job = inflight[j];
        break;
      end
    end
    if (job == null) begin
      fail("release with no buffer held");
      return;
    end
    if (release_buffer != BufferWidth'(job.buffer)) begin
      fail($sformatf("release of buffer %0d, job %0d owns %0d", release_buffer, job.id, job.buffer
           ));
    end else if (job.words_read != job.size.n || cycle < job.last_read_cycle + PoolReadLatency)
    begin
      fail($sformatf("job %0d buffer released before its last read returned", job.id));
    end else begin
      foreach (job.read_count[t]) begin
        if (job.read_count[t] != 1) begin
          fail($sformatf("job %0d storage index %0d read %0d times", job.id, t, job.read_count[t]));
          break;
        end
      end
    end
    job.released = 1'b1;
  endfunction

  // result of the oldest job, checked when first presented
  function automatic void observe_result();
    job_c job;
    if (inflight.size() == 0) begin
      fail("result with no job");
      return;
    end
    job = inflight[0];
    if (job.result_checked) begin
      return;
    end
    job.result_checked = 1'b1;
    results_compared++;
    if (job.sat_held) begin
      holds_compared++;
    end
    if (job.beats_seen != beats_of(job)) begin
      fail($sformatf("job %0d result after %0d of %0d beats", job.id, job.beats_seen, beats_of(job)
           ));
    end
    if (!job.released) begin
      fail($sformatf("job %0d result before the buffer was released", job.id));
    end
    if (result.seq != SeqWidth'(job.id) || result.desc_index != RingIndexWidth'(job.id + 1000) ||
        result.tag != TagWidth'(job.id * 3) || result.error != ErrNone) begin
      fail($sformatf("result fields %p for job %0d", result, job.id));
    end
    if (result.exponent != ExpWidth'(job.expected_exponent)) begin
      fail($sformatf(
           "job %0d exponent %0d, expected %0d", job.id, result.exponent, job.expected_exponent));
    end
    if (result.peak != MagWidth'(job.expected_peak)) begin
      fail($sformatf("job %0d peak %0d, expected %0d", job.id, result.peak, job.expected_peak));
    end
    if (result.sat_count != SatWidth'(job.expected_sat)) begin
      fail($sformatf(
           "job %0d sat count %0d, expected %0d", job.id, result.sat_count, job.expected_sat));
    end
    if (rate_check) begin
      check_rate(job);
    end
  endfunction

  function automatic void observe();
    if (read_valid()) begin
      observe_reads();
    end
    if (release_valid) begin
      observe_release();
    end
    if (result_valid) begin
      observe_result();
    end
    foreach (inflight[j]) begin
      if (inflight[j].beats_seen < beats_of(inflight[j])) begin
        if (inflight[j].beats_seen > 0 && !wr_data_valid) begin
          inflight[j].idle_between_beats++;
        end
        break;
      end
    end
    if (inflight.size() > most_in_flight) begin
      most_in_flight = inflight.size();
    end
  endfunction

  // with W always ready the beats must follow each other within the class limit
  function automatic void check_rate(job_c job);
    int size_class = class_of(job.size);
    int idle = int'(job.last_beat_cycle - job.first_beat_cycle + 1) - beats_of(job);
    int startup = int'(job.first_beat_cycle - job.accept_cycle);
    int limit = (size_class == 0) ? PowerOfTwoIdleLimit : PrecodingIdleLimit;
    rate_jobs[size_class]++;
    total_cycles[size_class] += job.last_beat_cycle - job.accept_cycle + 1;
    if (idle > worst_idle[size_class]) begin
      worst_idle[size_class] = idle;
    end
    if (startup > worst_startup[size_class]) begin
      worst_startup[size_class] = startup;
    end
    if (idle > limit || idle != job.idle_between_beats) begin
      fail($sformatf(
           "%0d points: %0d beats in %0d cycles, %0d idle, limit %0d",
           job.size.n,
           beats_of(
               job
           ),
           job.last_beat_cycle - job.first_beat_cycle + 1,
           idle,
           limit
           ));
    end
  endfunction

  function automatic void handshakes();
    if (computed_valid && computed_ready) begin
      job_c job = offered;
      expect_job(job);
      job.request_seen = 1'b0;
      job.beats_seen = 0;
      job.words_read = 0;
      job.read_count = new[job.size.n];
      job.released = 1'b0;
      job.result_checked = 1'b0;
      job.idle_between_beats = 0;
      job.accept_cycle = cycle;
      inflight.push_back(job);
      offered = null;
      computed_taken = 1'b1;
    end

    // requests in job order
    if (wr_req_valid && wr_req_ready) begin
      job_c job = null;
      foreach (inflight[j]) begin
        if (!inflight[j].request_seen) begin
          job = inflight[j];
          break;
        end
      end
      if (job == null) begin
        fail("write request with no job waiting for one");
      end else begin
        if (wr_req.addr != job.dst_addr || wr_req.beats != DmaBeatsWidth'(beats_of(
                job
            )) || wr_req.stride != job.dst_stride || wr_req.tag != DmaTagWidth'(job.id)) begin
          fail($sformatf("write request %p for job %0d", wr_req, job.id));
        end
        job.request_seen = 1'b1;
      end
    end

    // beats in job order, each behind its own request
    if (wr_data_valid && wr_data_ready) begin
      job_c job = null;
      foreach (inflight[j]) begin
        if (inflight[j].beats_seen < beats_of(inflight[j])) begin
          job = inflight[j];
          break;
        end
      end
      if (job == null) begin
        fail("write data beyond every job");
      end else begin
        int total = beats_of(job);
        if (!job.request_seen) begin
          fail($sformatf("job %0d write data before its request", job.id));
        end
        if (wr_data.strb != '1 || wr_data.last != (job.beats_seen == total - 1)) begin
          fail($sformatf(
               "job %0d beat %0d strobe %h last %b",
               job.id,
               job.beats_seen,
               wr_data.strb,
               wr_data.last
               ));
        end
        for (int j = 0; j < BeatSamples; j++) begin
          ppl_sample_t got = wr_data.data[32*j+:32];
          ppl_sample_t want = job.expected_samples[BeatSamples*job.beats_seen+j];
          samples_checked++;
          if (got !== want) begin
            fail($sformatf(
                 "job %0d (%0d points) sample %0d is %h, expected %h",
                 job.id,
                 job.size.n,
                 BeatSamples * job.beats_seen + j,
                 got,
                 want
                 ));
          end
        end
        if (job.beats_seen == 0) begin
          job.first_beat_cycle = cycle;
          if (gap_check && previous_last_beat >= 0) begin
            int gap = int'(cycle - previous_last_beat) - 1;
            gap_jobs++;
            gap_total += gap;
            if (gap > gap_worst) begin
              gap_worst = gap;
            end
            if (gap > gap_limit) begin
              fail($sformatf(
                   "%0d idle cycles before job %0d (%0d points), limit %0d",
                   gap,
                   job.id,
                   job.size.n,
                   gap_limit
                   ));
            end
          end
        end
        job.last_beat_cycle = cycle;
        job.beats_seen++;
        if (job.beats_seen == total) begin
          previous_last_beat = cycle;
        end
      end
    end

    if (result_valid && result_ready && inflight.size() != 0) begin
      last_done = inflight.pop_front();
      jobs_done++;
    end
  endfunction

  function automatic bit outputs_active();
    return read_valid() || release_valid || wr_req_valid || wr_data_valid || result_valid || busy;
  endfunction

  `include "buffers_tb_loop.svh"

  task automatic wait_drained();
    wait (queue.size() == 0 && inflight.size() == 0 && offered == null);
    repeat (3) @(negedge clk_i);
    if (busy) begin
      fail("drain busy with nothing queued");
    end
  endtask

  // a scenario passes only on results compared inside it
  task automatic scenario(string name, int start_errors);
    int compared = results_compared - scenario_mark;
    scenario_mark = results_compared;
    if (errors == start_errors && compared > 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d results compared)", name, compared);
    end
    $fflush();
  endtask

  task automatic all_ready(bit ready);
    request_ready_percent = ready ? 100 : 60;
    data_ready_percent = ready ? 100 : 60;
    result_ready_percent = ready ? 100 : 60;
    offer_percent = ready ? 100 : 70;
  endtask

  // a stream of jobs offered back to back with W always ready
  task automatic stream(string name, int n, int jobs, int limit);
    int start = errors;
    all_ready(1'b1);
    gap_check = 1'b1;
    gap_limit = limit;
    gap_jobs = 0;
    gap_worst = 0;
    gap_total = 0;
    previous_last_beat = -1;
    for (int j = 0; j < jobs; j++) begin
      new_job(n, DataRandom, ModeDynamic, j[0], 1'b1);
    end
    wait_drained();
    gap_check = 1'b0;
    $display("%0d-point stream: %0d gaps, at most %0d and on average %0.2f idle cycles", n,
             gap_jobs, gap_worst, real'(gap_total) / real'(gap_jobs));
    if (gap_jobs != jobs - 1) begin
      fail($sformatf("%0d gaps measured in a stream of %0d jobs", gap_jobs, jobs));
    end
    scenario(name, start);
    all_ready(1'b0);
  endtask

  initial begin
    int start;
    legal_sizes(sizes);
    reset_cycles = 2;

    // planned counts: every size three times, then the directed, stream and random jobs, of
    // which only the two after the reset are sure to finish
    results_planned = 3 * sizes.size() + 10 + 8 + 1 + 40 + 4 + 80 + 2;
    foreach (sizes[j]) begin
      samples_planned += 3 * sizes[j].n;
    end
    wait (rst_ni);

    // every legal size in both directions under random backpressure
    start = errors;
    if (sizes.size() != 59) begin
      fail($sformatf("%0d legal sizes, expected 59", sizes.size()));
    end
    foreach (sizes[j]) begin
      new_job(sizes[j].n, DataRandom, ModeDynamic, 1'b0, 1'b1);
      new_job(sizes[j].n, DataRandom, ModeDynamic, 1'b1, 1'b1);
    end
    wait_drained();
    scenario("every size", start);

    // corners of the output rule
    start = errors;
    new_job(128, DataFullScale, ModeDynamic, 1'b0, 1'b1);
    new_job(128, DataFullScale, ModeDynamic, 1'b1, 1'b1);
    new_job(256, DataZero, ModeDynamic, 1'b0, 1'b1);
    new_job(60, DataZero, ModeDynamic, 1'b1, 1'b1);
    new_job(128, DataInverseCorner, ModeDynamic, 1'b1, 1'b1);
    new_job(12, DataInverseCorner, ModeUnscaled, 1'b1, 1'b1);
    new_job(512, DataTies, ModeDynamic, 1'b0, 1'b1);
    new_job(36, DataTies, ModeFixed, 1'b1, 1'b1);
    new_job(24, DataFullScale, ModeUnscaled, 1'b0, 1'b1);
    new_job(3240, DataRandom, ModeFixed, 1'b0, 1'b1);
    wait_drained();
    scenario("output rule corners", start);

    // ranges that understate the data, so the conversion saturates and counts
    start = errors;
    for (int j = 0; j < 8; j++) begin
      new_job(j < 4 ? 128 : 60, DataFullScale, ModeDynamic, j[0], 1'b0);
    end
    wait_drained();
    scenario("saturation count", start);

    // full rate of one job with no write backpressure
    start = errors;
    all_ready(1'b1);
    serial = 1'b1;
    new_job(4096, DataRandom, ModeDynamic, 1'b0, 1'b1);
    wait_drained();
    $display("4096-point drain: %0d beats in %0d cycles, %0d idle cycles between beats", beats_of(
             last_done), last_done.last_beat_cycle - last_done.first_beat_cycle + 1,
             last_done.idle_between_beats);
    if (last_done.last_beat_cycle - last_done.first_beat_cycle + 1 != 1024 ||
        last_done.idle_between_beats != 0) begin
      fail("the drain did not keep up four words a cycle");
    end
    scenario("full rate", start);

    // rate and start-up of every legal size alone, with W always ready
    start = errors;
    rate_check = 1'b1;
    foreach (sizes[j]) begin
      new_job(sizes[j].n, DataRandom, ModeDynamic, j[0], 1'b1);
    end
    wait_drained();
    rate_check = 1'b0;
    serial = 1'b0;
    for (int c = 0; c < NumClasses; c++) begin
      $display(
          "%-12s %2d sizes, at most %0d idle cycles between beats, start-up %0d cycles, %0d cycles from accept to last beat in all",
          class_name[c], rate_jobs[c], worst_idle[c], worst_startup[c], total_cycles[c]);
    end
    if (rate_jobs[0] + rate_jobs[1] + rate_jobs[2] != 59) begin
      fail("rate figures missing for some sizes");
    end
    scenario("rate of every size", start);

    // back-to-back jobs
    stream("back-to-back 12-point jobs", 12, 40, SmallGapLimit);
    stream("back-to-back 4096-point jobs", 4096, 4, LargeGapLimit);

    // random jobs under random backpressure
    start = errors;
    all_ready(1'b0);
    for (int j = 0; j < 80; j++) begin
      size_t size;
      size = sizes[$urandom_range(sizes.size()-1)];
      if (size.n > 1024 && $urandom_range(3) != 0) begin
        size = sizes[$urandom_range(8)];
      end
      new_job(size.n, data_e'($urandom_range(5)), ppl_mode_e'($urandom_range(2)), 1'($urandom_range(
              1)), $urandom_range(4) != 0);
    end
    wait_drained();
    scenario("random jobs", start);

    // reset with several jobs inside, a job offered in the first cycle after it
    start = errors;
    offer_percent = 100;
    new_job(2048, DataRandom, ModeDynamic, 1'b1, 1'b1);
    new_job(12, DataRandom, ModeDynamic, 1'b0, 1'b1);
    new_job(24, DataRandom, ModeDynamic, 1'b0, 1'b1);
    repeat (300) @(negedge clk_i);
    if (inflight.size() < 2) begin
      fail($sformatf("only %0d jobs inside the drain before the reset", inflight.size()));
    end
    reset_cycles  = 3;
    reset_request = 1'b1;
    wait (!rst_ni);
    new_job(128, DataRandom, ModeDynamic, 1'b0, 1'b1);
    new_job(12, DataInverseCorner, ModeDynamic, 1'b1, 1'b1);
    wait (rst_ni);
    #1;
    if (!computed_valid) begin
      fail("no job offered in the first cycle after reset");
    end
    offer_percent = 70;
    wait_drained();
    scenario("reset in mid-drain", start);

    $display("%0d jobs, %0d with saturation, %0d held at 65535, at most %0d jobs inside",
             jobs_done, sat_jobs, sat_holds, most_in_flight);

    // No job can reach the hold through the engine, so it is reached from the intake count.
    // Results at the hold are held to a plan of their own.
    $display(
        "drain: %0d scenarios closed (%0d planned), %0d results compared (%0d planned), %0d samples checked (%0d planned), %0d holds compared (%0d planned)",
        passed + failed, ScenariosPlanned, results_compared, results_planned, samples_checked,
        samples_planned, holds_compared, HoldsPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
