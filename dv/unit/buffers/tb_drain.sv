`timescale 1ns / 1ps

module tb_drain;

  import ppl_pkg::*;
  import buffers_ref_pkg::*;

  localparam int WatchdogCycles = 300000;
  localparam int FullScale = 1 << (WordWidth - 1);

  typedef enum {
    DataRandom,
    DataFullScale,
    DataSmall,
    DataZero,
    DataInverseCorner,
    DataTies
  } data_e;

  typedef struct {
    int id;
    int log2n;
    bit inverse;
    ppl_mode_e mode;
    int out_shift;
    int exponent;
    int peak;
    int i_max;
    int i_min;
    int q_max;
    int q_min;
    int sat_count;
    bit consistent;
    int buffer;
    logic [AddrWidth-1:0] dst_addr;
    ppl_word_t words[];
  } job_t;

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
  job_t queue[$];
  job_t active;
  bit have_active = 1'b0;
  ppl_word_t mem[NumBuffers][NumBanks][BankDepth];
  rdata_t returns[$];

  // expected output of the active job
  ppl_sample_t expected_samples[];
  int expected_peak;
  int expected_sat;
  int expected_exponent;

  // progress of the active job
  bit request_seen;
  int beats_seen;
  int reads_seen;
  longint last_read_cycle;
  bit released;
  bit result_checked;
  longint first_beat_cycle;
  longint last_beat_cycle;
  int idle_between_beats;

  // knobs
  int offer_percent = 70;
  int request_ready_percent = 60;
  int data_ready_percent = 60;
  int result_ready_percent = 60;
  bit reset_request = 1'b0;
  int reset_cycles = 0;
  bit computed_taken = 1'b0;

  longint cycle = 0;
  int next_id = 1;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int samples_checked = 0;
  int jobs_done = 0;
  int sat_jobs = 0;

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR at cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic int random_word(data_e kind, int k, int n);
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

  function automatic void new_job(int log2n, data_e kind, ppl_mode_e mode, bit inverse,
                                  bit consistent_range);
    job_t job;
    int n = 1 << log2n;
    int peak = 0;
    int extent[4] = '{-FullScale, FullScale - 1, -FullScale, FullScale - 1};
    job.id = next_id++;
    job.log2n = log2n;
    job.inverse = inverse;
    job.mode = mode;
    job.out_shift = $urandom_range(15);
    job.exponent = int'($urandom_range(90)) - 30;
    job.sat_count = ($urandom_range(3) == 0) ? 65535 - $urandom_range(20) : $urandom_range(1000);
    job.buffer = $urandom_range(NumBuffers - 1);
    job.dst_addr = AddrWidth'({$urandom_range(255), 24'h0} + (job.id << 16));
    job.words = new[n];
    foreach (job.words[k]) begin
      job.words[k].i = WordWidth'(random_word(kind, k, n));
      job.words[k].q = WordWidth'(random_word(kind, k, n));
      if (kind == DataInverseCorner && k == n - 1) begin
        job.words[k].q = WordWidth'(-32768);
      end
      peak |= mag(int'(job.words[k].i)) | mag(int'(job.words[k].q));
      if (consistent_range || k < n / 8) begin
        extent[0] = (int'(job.words[k].i) > extent[0]) ? int'(job.words[k].i) : extent[0];
        extent[1] = (int'(job.words[k].i) < extent[1]) ? int'(job.words[k].i) : extent[1];
        extent[2] = (int'(job.words[k].q) > extent[2]) ? int'(job.words[k].q) : extent[2];
        extent[3] = (int'(job.words[k].q) < extent[3]) ? int'(job.words[k].q) : extent[3];
      end
    end
    job.peak = peak;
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

  function automatic ppl_computed_t computed_of(job_t job);
    ppl_computed_t c = '0;
    c.job.seq = SeqWidth'(job.id);
    c.job.desc_index = RingIndexWidth'(job.id + 1000);
    c.job.tag = TagWidth'(job.id * 3);
    c.job.p2 = 4'(job.log2n);
    c.job.inverse = job.inverse;
    c.job.mode = job.mode;
    c.job.schedule = ScheduleWidth'(job.out_shift) << 24;
    c.job.dst_addr = job.dst_addr;
    c.job.dst_stride = 1;
    c.job.src_stride = 1;
    c.plan.n_log2 = 4'(job.log2n);
    c.plan.num_passes = 4'(num_passes(job.log2n));
    c.plan.first_log2 = 2'((job.log2n % 3 == 0) ? 3 : job.log2n % 3);
    c.buffer = BufferWidth'(job.buffer);
    c.exponent = ExpWidth'(job.exponent);
    c.peak = PeakWidth'(job.peak);
    c.range.i_max = WordWidth'(job.i_max);
    c.range.i_min = WordWidth'(job.i_min);
    c.range.q_max = WordWidth'(job.q_max);
    c.range.q_min = WordWidth'(job.q_min);
    c.sat_count = SatWidth'(job.sat_count);
    return c;
  endfunction

  // output rule of the specification, written out for every sample of the job
  function automatic void expect_job(job_t job);
    int n = 1 << job.log2n;
    longint q_high = job.inverse ? -longint'(job.q_min) : longint'(job.q_max);
    longint q_low = job.inverse ? -longint'(job.q_max) : longint'(job.q_min);
    longint high = (longint'(job.i_max) > q_high) ? longint'(job.i_max) : q_high;
    longint low = (longint'(job.i_min) < q_low) ? longint'(job.i_min) : q_low;
    int s = output_shift(job.mode, high, low, job.out_shift);
    int events = 0;
    expected_samples = new[n];
    expected_peak = 0;
    for (int k = 0; k < n; k++) begin
      longint i = longint'(int'(job.words[k].i));
      longint q = longint'(int'(job.words[k].q));
      int out_i;
      int out_q;
      if (job.inverse) begin
        q = -q;
      end
      out_i = saturate16(shift(i, s), events);
      out_q = saturate16(shift(q, s), events);
      expected_samples[k].i = SampleWidth'(out_i);
      expected_samples[k].q = SampleWidth'(out_q);
      if ((out_i < 0 ? -out_i : out_i) > expected_peak) begin
        expected_peak = out_i < 0 ? -out_i : out_i;
      end
      if ((out_q < 0 ? -out_q : out_q) > expected_peak) begin
        expected_peak = out_q < 0 ? -out_q : out_q;
      end
    end
    expected_sat = job.sat_count + events;
    if (expected_sat > 65535) begin
      expected_sat = 65535;
    end
    expected_exponent = job.exponent + s;
    if (events != 0) begin
      sat_jobs++;
      if (job.mode == ModeDynamic && job.consistent) begin
        fail($sformatf("model of job %0d saturates in dynamic mode with a true range", job.id));
      end
    end
  endfunction

  function automatic void place_job(job_t job);
    for (int k = 0; k < (1 << job.log2n); k++) begin
      int bank;
      int offset;
      bank_place(job.log2n, k, bank, offset);
      mem[job.buffer][bank][offset] = job.words[k];
    end
  endfunction

  function automatic void clear_model();
    queue.delete();
    returns.delete();
    have_active = 1'b0;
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

  function automatic void drive();
    if (computed_taken) begin
      computed_valid = 1'b0;
      computed_taken = 1'b0;
    end
    if (!computed_valid && !have_active && queue.size() != 0 && $urandom_range(
            99
        ) < offer_percent) begin
      computed_valid = 1'b1;
      computed = computed_of(queue[0]);
      place_job(queue[0]);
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

  function automatic void observe();
    // buffer reads
    if (read_valid()) begin
      rdata_t r;
      bit [NumBanks-1:0] banks = '0;
      r.cycle = cycle + PoolReadLatency;
      r.valid = '0;
      if (!have_active || released) begin
        fail("buffer read outside a job");
      end else if (read.buffer != BufferWidth'(active.buffer)) begin
        fail($sformatf("read of buffer %0d, the job owns %0d", read.buffer, active.buffer));
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (read.lanes[l].valid) begin
          if (banks[read.lanes[l].bank]) begin
            fail("two read lanes on one bank");
          end
          banks[read.lanes[l].bank] = 1'b1;
          r.valid[l] = 1'b1;
          r.data[l] = mem[read.buffer][read.lanes[l].bank][read.lanes[l].offset];
        end
      end
      reads_seen++;
      last_read_cycle = cycle;
      returns.push_back(r);
    end

    if (release_valid) begin
      if (!have_active || released) begin
        fail("release outside a job or twice");
      end else if (release_buffer != BufferWidth'(active.buffer)) begin
        fail($sformatf("release of buffer %0d, the job owns %0d", release_buffer, active.buffer));
      end else if (reads_seen != (1 << active.log2n) / BeatSamples ||
                   cycle < last_read_cycle + PoolReadLatency) begin
        fail("buffer released before its last read returned");
      end
      released = 1'b1;
    end

    // result, checked when first presented
    if (result_valid && have_active && !result_checked) begin
      result_checked = 1'b1;
      if (beats_seen != (1 << active.log2n) / BeatSamples) begin
        fail($sformatf(
             "result after %0d of %0d beats", beats_seen, (1 << active.log2n) / BeatSamples));
      end
      if (!released) begin
        fail("result before the buffer was released");
      end
      if (result.seq != SeqWidth'(active.id) || result.desc_index != RingIndexWidth'(active.id + 1000) ||
          result.tag != TagWidth'(active.id * 3) || result.error != ErrNone) begin
        fail($sformatf("result fields %p for job %0d", result, active.id));
      end
      if (result.exponent != ExpWidth'(expected_exponent)) begin
        fail($sformatf(
             "job %0d exponent %0d, expected %0d", active.id, result.exponent, expected_exponent));
      end
      if (result.peak != MagWidth'(expected_peak)) begin
        fail($sformatf("job %0d peak %0d, expected %0d", active.id, result.peak, expected_peak));
      end
      if (result.sat_count != SatWidth'(expected_sat)) begin
        fail($sformatf(
             "job %0d sat count %0d, expected %0d", active.id, result.sat_count, expected_sat));
      end
    end else if (result_valid && !have_active) begin
      fail("result with no job");
    end

    if (have_active && beats_seen > 0 && beats_seen < (1 << active.log2n) / BeatSamples &&
        !wr_data_valid) begin
      idle_between_beats++;
    end
  endfunction

  function automatic void handshakes();
    if (computed_valid && computed_ready) begin
      computed_taken = 1'b1;
      active = queue.pop_front();
      have_active = 1'b1;
      expect_job(active);
      request_seen = 1'b0;
      beats_seen = 0;
      reads_seen = 0;
      released = 1'b0;
      result_checked = 1'b0;
      idle_between_beats = 0;
    end

    if (wr_req_valid && wr_req_ready) begin
      if (!have_active || request_seen) begin
        fail("write request outside a job or twice");
      end else if (wr_req.addr != active.dst_addr ||
                   wr_req.beats != DmaBeatsWidth'((1 << active.log2n) / BeatSamples)) begin
        fail($sformatf("write request %p for job %0d", wr_req, active.id));
      end
      request_seen = 1'b1;
    end

    if (wr_data_valid && wr_data_ready) begin
      int total = (1 << active.log2n) / BeatSamples;
      if (!have_active || !request_seen) begin
        fail("write data before its request");
      end else if (beats_seen >= total) begin
        fail("write data beyond the job");
      end else begin
        if (wr_data.strb != '1 || wr_data.last != (beats_seen == total - 1)) begin
          fail($sformatf("beat %0d strobe %h last %b", beats_seen, wr_data.strb, wr_data.last));
        end
        for (int j = 0; j < BeatSamples; j++) begin
          ppl_sample_t got = wr_data.data[32*j+:32];
          ppl_sample_t want = expected_samples[BeatSamples*beats_seen+j];
          samples_checked++;
          if (got !== want) begin
            fail($sformatf(
                 "job %0d sample %0d is %h, expected %h",
                 active.id,
                 BeatSamples * beats_seen + j,
                 got,
                 want
                 ));
          end
        end
        if (beats_seen == 0) begin
          first_beat_cycle = cycle;
        end
        last_beat_cycle = cycle;
        beats_seen++;
      end
    end

    if (result_valid && result_ready && have_active) begin
      have_active = 1'b0;
      jobs_done++;
    end
  endfunction

  // cycle loop: outputs are looked at just after the falling edge, inputs change at it
  initial begin
    idle_inputs();
    clear_model();
    forever begin
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        idle_inputs();
        if (read_valid() || release_valid || wr_req_valid || wr_data_valid || result_valid ||
            busy) begin
          fail("outputs active during reset");
        end
        if (reset_cycles > 0) begin
          reset_cycles--;
        end else begin
          rst_ni = 1'b1;
        end
      end
      if (rst_ni) begin
        drive();
        #1;
        observe();
        handshakes();
        if (reset_request) begin
          #2;
          rst_ni = 1'b0;
          reset_request = 1'b0;
          clear_model();
        end
      end
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk_i);
    $display("ERROR watchdog expired");
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

  task automatic wait_drained();
    wait (queue.size() == 0 && !have_active);
    repeat (3) @(negedge clk_i);
    if (busy) begin
      fail("drain busy with nothing queued");
    end
  endtask

  task automatic scenario(string name, int start_errors);
    if (errors == start_errors) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    int start;
    reset_cycles = 2;
    wait (rst_ni);

    // every size and direction, dynamic scaling
    start = errors;
    for (int log2n = 7; log2n <= 12; log2n++) begin
      new_job(log2n, DataRandom, ModeDynamic, 1'b0, 1'b1);
      new_job(log2n, DataSmall, ModeDynamic, 1'b1, 1'b1);
    end
    wait_drained();
    scenario("every size", start);

    // corners of the output rule
    start = errors;
    new_job(7, DataFullScale, ModeDynamic, 1'b0, 1'b1);
    new_job(7, DataFullScale, ModeDynamic, 1'b1, 1'b1);
    new_job(8, DataZero, ModeDynamic, 1'b0, 1'b1);
    new_job(8, DataZero, ModeDynamic, 1'b1, 1'b1);
    new_job(7, DataInverseCorner, ModeDynamic, 1'b1, 1'b1);
    new_job(7, DataInverseCorner, ModeUnscaled, 1'b1, 1'b1);
    new_job(9, DataTies, ModeDynamic, 1'b0, 1'b1);
    new_job(9, DataTies, ModeFixed, 1'b1, 1'b1);
    new_job(7, DataFullScale, ModeUnscaled, 1'b0, 1'b1);
    new_job(7, DataRandom, ModeFixed, 1'b0, 1'b1);
    wait_drained();
    scenario("output rule corners", start);

    // ranges that understate the data, so the conversion saturates and counts
    start = errors;
    for (int j = 0; j < 8; j++) begin
      new_job(7, DataFullScale, ModeDynamic, j[0], 1'b0);
    end
    wait_drained();
    scenario("saturation count", start);

    // full rate with no write backpressure
    start = errors;
    request_ready_percent = 100;
    data_ready_percent = 100;
    result_ready_percent = 100;
    offer_percent = 100;
    new_job(12, DataRandom, ModeDynamic, 1'b0, 1'b1);
    wait_drained();
    $display("4096-point drain: %0d beats in %0d cycles, %0d idle cycles between beats",
             beats_seen, last_beat_cycle - first_beat_cycle + 1, idle_between_beats);
    if (last_beat_cycle - first_beat_cycle + 1 != 1024 || idle_between_beats != 0) begin
      fail("the drain did not keep up four words a cycle");
    end
    scenario("full rate", start);

    // random jobs under random backpressure
    start = errors;
    request_ready_percent = 60;
    data_ready_percent = 60;
    result_ready_percent = 60;
    offer_percent = 70;
    for (int j = 0; j < 60; j++) begin
      int log2n;
      log2n = ($urandom_range(9) == 0) ? $urandom_range(10, 12) : $urandom_range(7, 9);
      new_job(log2n, data_e'($urandom_range(5)), ppl_mode_e'($urandom_range(2)), 1'($urandom_range(1
              )), $urandom_range(4) != 0);
    end
    wait_drained();
    scenario("random jobs", start);

    // reset in mid-drain, a job offered in the first cycle after it
    start = errors;
    new_job(11, DataRandom, ModeDynamic, 1'b1, 1'b1);
    repeat (300) @(negedge clk_i);
    reset_cycles  = 3;
    reset_request = 1'b1;
    offer_percent = 100;
    wait (!rst_ni);
    new_job(7, DataRandom, ModeDynamic, 1'b0, 1'b1);
    new_job(8, DataInverseCorner, ModeDynamic, 1'b1, 1'b1);
    wait (rst_ni);
    #1;
    if (!computed_valid) begin
      fail("no job offered in the first cycle after reset");
    end
    offer_percent = 70;
    wait_drained();
    scenario("reset in mid-drain", start);

    $display("%0d samples checked, %0d jobs, %0d with saturation", samples_checked, jobs_done,
             sat_jobs);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
