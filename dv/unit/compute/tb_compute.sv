module tb_compute;
  import ppl_pkg::*;

  localparam int Turnaround = PoolReadLatency + ButterflyLatency + 1;
  localparam int AcceptLead = 8;
  localparam int Seed = 20261;
  localparam longint WatchdogCycles = 2_000_000;
  localparam longint KernelK = 46341;
  localparam int TwiddleBits = 16;
  localparam int OperandBits = 18;
  localparam int WordBits = 20;

  typedef enum int {
    PatRandom,
    PatGauss,
    PatDc,
    PatAlternate,
    PatImpulseLast,
    PatZero,
    PatSmall,
    PatTone,
    PatWide
  } pattern_e;

  class job_c;
    int id;
    int n_log2;
    int n;
    int num_passes;
    ppl_mode_e mode;
    bit inverse;
    pattern_e pattern;
    logic [ScheduleWidth-1:0] schedule;
    int radix[];
    int span[];
    longint in_i[];
    longint in_q[];
    longint a_i[];
    longint a_q[];
    longint out_i[];
    longint out_q[];
    longint load_peak;
    longint peak;
    int exponent;
    int sat;
    ppl_job_t job;
    ppl_plan_t plan;
    logic [BufferWidth-1:0] buffer;
    longint accept_cycle;
  endclass

  typedef struct {
    int groups;
    int passes;
    longint accept_cycle;
  } watch_t;

  logic clk;
  logic rst_n;
  longint cycle;

  // compute ports
  logic loaded_valid;
  logic loaded_ready;
  ppl_loaded_t loaded;
  logic dst_claim_valid;
  logic dst_claim_ready;
  logic [BufferWidth-1:0] dst_claim_buffer;
  logic head_has_dst;
  ppl_port_t compute_read;
  ppl_rdata_t compute_rdata;
  ppl_port_t compute_write;
  logic computed_valid;
  logic computed_ready;
  ppl_computed_t computed;
  logic busy;

  // pool ports of the load and drain agents
  logic load_claim_valid;
  logic load_claim_ready;
  logic [BufferWidth-1:0] load_claim_buffer;
  logic drain_release_valid;
  logic [BufferWidth-1:0] drain_release_buffer;
  logic [NumBuffers-1:0] buffer_free;
  ppl_port_t load_write;
  ppl_port_t drain_read;
  ppl_rdata_t drain_rdata;

  ppl_compute u_compute (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .loaded_valid_i    (loaded_valid),
      .loaded_ready_o    (loaded_ready),
      .loaded_i          (loaded),
      .dst_claim_valid_o (dst_claim_valid),
      .dst_claim_ready_i (dst_claim_ready),
      .dst_claim_buffer_i(dst_claim_buffer),
      .head_has_dst_o    (head_has_dst),
      .read_o            (compute_read),
      .rdata_i           (compute_rdata),
      .write_o           (compute_write),
      .computed_valid_o  (computed_valid),
      .computed_ready_i  (computed_ready),
      .computed_o        (computed),
      .busy_o            (busy)
  );

  ppl_buffer_pool u_pool (
      .clk_i                 (clk),
      .rst_ni                (rst_n),
      .load_claim_valid_i    (load_claim_valid),
      .load_claim_ready_o    (load_claim_ready),
      .load_claim_buffer_o   (load_claim_buffer),
      .dst_claim_valid_i     (dst_claim_valid),
      .dst_claim_ready_o     (dst_claim_ready),
      .dst_claim_buffer_o    (dst_claim_buffer),
      .head_has_dst_i        (head_has_dst),
      .load_release_valid_i  (1'b0),
      .load_release_buffer_i ('0),
      .drain_release_valid_i (drain_release_valid),
      .drain_release_buffer_i(drain_release_buffer),
      .free_o                (buffer_free),
      .load_write_i          (load_write),
      .compute_read_i        (compute_read),
      .compute_rdata_o       (compute_rdata),
      .compute_write_i       (compute_write),
      .drain_read_i          (drain_read),
      .drain_rdata_o         (drain_rdata)
  );

  // results
  int passed;
  int failed;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  // reference arithmetic
  function automatic longint rnd(input longint v, input int k);
    longint q;
    longint r;
    longint half;
    if (k <= 0) return v;
    q = v >>> k;
    r = v - (q <<< k);
    half = longint'(1) <<< (k - 1);
    if (r > half || (r == half && q[0])) q = q + 1;
    return q;
  endfunction

  function automatic longint sh(input longint v, input int s);
    if (s > 0) return rnd(v, s);
    return v <<< (-s);
  endfunction

  function automatic longint sat(input longint v, input int w, inout int events);
    longint top;
    top = (longint'(1) <<< (w - 1)) - 1;
    if (v > top) begin
      events++;
      return top;
    end
    if (v < -top - 1) begin
      events++;
      return -top - 1;
    end
    return v;
  endfunction

  function automatic longint mag(input longint v);
    return (v < 0) ? -v - 1 : v;
  endfunction

  function automatic int bits(input longint p);
    int b;
    b = 0;
    while (p != 0) begin
      b++;
      p = p >> 1;
    end
    return b;
  endfunction

  function automatic int dynamic_shift(input longint peak);
    int b;
    b = bits(peak);
    return (b <= 17) ? b - 17 : b - 16;
  endfunction

  function automatic void twiddle(input int k, output longint c, output longint d);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * real'(k) / 4096.0;
    c = longint'($floor($cos(angle) * 65536.0 + 0.5));
    d = longint'($floor(-$sin(angle) * 65536.0 + 0.5));
  endfunction

  // (x, y) times (-i)^e
  function automatic void rotate(input longint x, input longint y, input int e, output longint rx,
                                 output longint ry);
    case (e % 4)
      0: begin
        rx = x;
        ry = y;
      end
      1: begin
        rx = y;
        ry = -x;
      end
      2: begin
        rx = -x;
        ry = -y;
      end
      default: begin
        rx = -y;
        ry = x;
      end
    endcase
  endfunction

  // y_k = sum over m of t_m (-i)^(m k), for r = 2 and 4
  function automatic void small_dft(input int r, input longint ti[8], input longint tq[8],
                                    output longint yi[8], output longint yq[8]);
    longint rx;
    longint ry;
    for (int k = 0; k < r; k++) begin
      yi[k] = 0;
      yq[k] = 0;
      for (int m = 0; m < r; m++) begin
        rotate(ti[m], tq[m], (m * k * (4 / r)) % 4, rx, ry);
        yi[k] += rx;
        yq[k] += ry;
      end
    end
  endfunction

  function automatic void radix8(input longint ti[8], input longint tq[8], output longint yi[8],
                                 output longint yq[8]);
    longint ui[4], uq[4], vi[4], vq[4];
    longint x, y, rx, ry;
    for (int m = 0; m < 4; m++) begin
      ui[m] = ti[m] + ti[m+4];
      uq[m] = tq[m] + tq[m+4];
      vi[m] = ti[m] - ti[m+4];
      vq[m] = tq[m] - tq[m+4];
    end
    x = vi[1];
    y = vq[1];
    vi[1] = rnd(KernelK * (x + y), TwiddleBits);
    vq[1] = rnd(KernelK * (y - x), TwiddleBits);
    x = vi[2];
    y = vq[2];
    vi[2] = y;
    vq[2] = -x;
    x = vi[3];
    y = vq[3];
    vi[3] = rnd(KernelK * (y - x), TwiddleBits);
    vq[3] = rnd(-KernelK * (x + y), TwiddleBits);
    for (int q = 0; q < 4; q++) begin
      yi[2*q]   = 0;
      yq[2*q]   = 0;
      yi[2*q+1] = 0;
      yq[2*q+1] = 0;
      for (int m = 0; m < 4; m++) begin
        rotate(ui[m], uq[m], m * q, rx, ry);
        yi[2*q] += rx;
        yq[2*q] += ry;
        rotate(vi[m], vq[m], m * q, rx, ry);
        yi[2*q+1] += rx;
        yq[2*q+1] += ry;
      end
    end
  endfunction

  // reference passes of one job, unpipelined
  function automatic void predict(job_c j);
    longint ai[], aq[], bi[], bq[];
    longint oi[8], oq[8], ti[8], tq[8], yi[8], yq[8];
    longint c, d, prev_peak;
    int s, g, r, span_before;

    ai = j.a_i;
    aq = j.a_q;
    bi = new[j.n];
    bq = new[j.n];
    j.exponent = 0;
    j.sat = 0;
    prev_peak = j.load_peak;
    for (int p = 0; p < j.num_passes; p++) begin
      r = j.radix[p];
      span_before = (p == 0) ? 1 : j.span[p-1];
      unique case (j.mode)
        ModeDynamic: s = dynamic_shift(prev_peak);
        ModeFixed: s = int'(j.schedule[3*p+:3]);
        default: s = 0;
      endcase
      if (j.mode == ModeUnscaled) g = 0;
      else g = (r == 8) ? 2 : (r == 4) ? 1 : 0;

      for (int b = 0; b < j.n; b += j.span[p]) begin
        for (int jj = 0; jj < span_before; jj++) begin
          for (int m = 0; m < r; m++) begin
            oi[m] = sat(sh(ai[b+m*span_before+jj], s), OperandBits, j.sat);
            oq[m] = sat(sh(aq[b+m*span_before+jj], s), OperandBits, j.sat);
            twiddle((m * jj * 4096 / j.span[p]) % 4096, c, d);
            ti[m] = rnd(oi[m] * c - oq[m] * d, TwiddleBits);
            tq[m] = rnd(oi[m] * d + oq[m] * c, TwiddleBits);
          end
          if (r == 8) radix8(ti, tq, yi, yq);
          else small_dft(r, ti, tq, yi, yq);
          for (int k = 0; k < r; k++) begin
            bi[b+k*span_before+jj] = sat(rnd(yi[k], g), WordBits, j.sat);
            bq[b+k*span_before+jj] = sat(rnd(yq[k], g), WordBits, j.sat);
          end
        end
      end

      j.peak = 0;
      for (int t = 0; t < j.n; t++) begin
        j.peak |= mag(bi[t]) | mag(bq[t]);
      end
      prev_peak = j.peak;
      j.exponent += s + g;
      ai = bi;
      aq = bq;
      bi = new[j.n];
      bq = new[j.n];
    end
    j.out_i = ai;
    j.out_q = aq;
    if (j.sat > 65535) j.sat = 65535;
  endfunction

  // storage index to input sample
  function automatic int reverse(job_c j, int t);
    int rest;
    int n;
    rest = t;
    n = 0;
    for (int p = 0; p < j.num_passes; p++) begin
      n += (rest % j.radix[p]) * (j.n / j.span[p]);
      rest = rest / j.radix[p];
    end
    return n;
  endfunction

  function automatic logic [BankWidth-1:0] bank_of(job_c j, int t);
    int sum;
    int rest;
    rest = t;
    sum  = (8 / j.radix[0]) * (rest % j.radix[0]);
    rest = rest / j.radix[0];
    for (int p = 1; p < j.num_passes; p++) begin
      sum += rest % 8;
      rest = rest / 8;
    end
    return BankWidth'(sum % 8);
  endfunction

  function automatic longint sample (input longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  function automatic job_c make_job(int id, int n_log2, ppl_mode_e mode, bit inverse,
                                    pattern_e pattern);
    job_c j;
    int   rem;
    real  angle;
    j = new();
    j.id = id;
    j.n_log2 = n_log2;
    j.n = 1 << n_log2;
    j.num_passes = (n_log2 + 2) / 3;
    j.mode = mode;
    j.inverse = inverse;
    j.pattern = pattern;
    j.radix = new[j.num_passes];
    j.span = new[j.num_passes];
    rem = n_log2 % 3;
    j.radix[0] = (rem == 1) ? 2 : (rem == 2) ? 4 : 8;
    j.span[0] = j.radix[0];
    for (int p = 1; p < j.num_passes; p++) begin
      j.radix[p] = 8;
      j.span[p]  = j.span[p-1] * 8;
    end

    // schedule for fixed mode, zero elsewhere
    j.schedule = '0;
    if (mode == ModeFixed) begin
      for (int p = 0; p < j.num_passes; p++) begin
        j.schedule[3*p+:3] = 3'($urandom_range(0, 7));
      end
      j.schedule[27:24] = 4'($urandom_range(0, 15));
    end

    // plan
    j.plan = '0;
    j.plan.n_log2 = 4'(n_log2);
    j.plan.num_passes = (PassWidth + 1)'(j.num_passes);
    j.plan.first_log2 = 2'((rem == 0) ? 3 : rem);
    j.plan.output_shift = j.schedule[27:24];
    for (int p = 0; p < j.num_passes; p++) begin
      j.plan.passes[p].radix = (j.radix[p] == 2) ? Radix2 : (j.radix[p] == 4) ? Radix4 : Radix8;
      j.plan.passes[p].span_log2 = 4'($clog2(p == 0 ? 1 : j.span[p-1]));
      j.plan.passes[p].twiddle_shift = 4'(12 - $clog2(j.span[p]));
      j.plan.passes[p].store_shift =
          (mode == ModeUnscaled) ? 2'd0 : (j.radix[p] == 8) ? 2'd2 : (j.radix[p] == 4) ? 2'd1 : 2'd0;
      j.plan.passes[p].fixed_shift = j.schedule[3*p+:3];
    end

    // descriptor fields are carried through unchanged
    j.job = '0;
    j.job.seq = SeqWidth'(id);
    j.job.desc_index = RingIndexWidth'($urandom);
    j.job.tag = TagWidth'($urandom);
    j.job.p2 = 4'(n_log2);
    j.job.inverse = inverse;
    j.job.mode = mode;
    j.job.src_addr = AddrWidth'({$urandom, $urandom}) & ~AddrWidth'(15);
    j.job.dst_addr = AddrWidth'({$urandom, $urandom}) & ~AddrWidth'(15);
    j.job.src_stride = 1;
    j.job.dst_stride = 1;
    j.job.schedule = j.schedule;
    j.job.error = ErrNone;

    // input
    j.in_i = new[j.n];
    j.in_q = new[j.n];
    for (int k = 0; k < j.n; k++) begin
      unique case (pattern)
        PatRandom: begin
          j.in_i[k] = longint'($urandom_range(0, 65535)) - 32768;
          j.in_q[k] = longint'($urandom_range(0, 65535)) - 32768;
        end
        PatGauss: begin
          j.in_i[k] = 0;
          j.in_q[k] = 0;
          for (int u = 0; u < 4; u++) begin
            j.in_i[k] += longint'($urandom_range(0, 16383)) - 8192;
            j.in_q[k] += longint'($urandom_range(0, 16383)) - 8192;
          end
        end
        PatDc: begin
          j.in_i[k] = 32767;
          j.in_q[k] = -32768;
        end
        PatAlternate: begin
          j.in_i[k] = (k % 2 == 0) ? 32767 : -32768;
          j.in_q[k] = (k % 2 == 0) ? -32768 : 32767;
        end
        PatImpulseLast: begin
          j.in_i[k] = (k == j.n - 1) ? -32768 : 0;
          j.in_q[k] = (k == j.n - 1) ? -32768 : 0;
        end
        PatZero: begin
          j.in_i[k] = 0;
          j.in_q[k] = 0;
        end
        PatSmall: begin
          j.in_i[k] = longint'($urandom_range(0, 14)) - 7;
          j.in_q[k] = longint'($urandom_range(0, 14)) - 7;
        end
        default: begin
          angle = 2.0 * 3.14159265358979323846 * real'(37 * k % j.n) / real'(j.n);
          j.in_i[k] = sample (longint'($floor(32767.0 * $cos(angle) + 0.5)));
          j.in_q[k] = sample (longint'($floor(32767.0 * $sin(angle) + 0.5)));
        end
      endcase
    end

    // the load
    j.a_i = new[j.n];
    j.a_q = new[j.n];
    j.load_peak = 0;
    for (int t = 0; t < j.n; t++) begin
      j.a_i[t] = j.in_i[reverse(j, t)];
      j.a_q[t] = inverse ? -j.in_q[reverse(j, t)] : j.in_q[reverse(j, t)];
      if (pattern == PatWide) begin
        j.a_i[t] = longint'($urandom_range(0, 1048575)) - 524288;
        j.a_q[t] = longint'($urandom_range(0, 1048575)) - 524288;
      end
      j.load_peak |= mag(j.a_i[t]) | mag(j.a_q[t]);
    end

    predict(j);
    return j;
  endfunction

  // the model against a double-precision DFT of the same input
  function automatic real model_sqnr(job_c j);
    real cos_table[], sin_table[];
    real xr, xi, er, ei, scale, angle, signal, noise;
    int index;
    cos_table = new[j.n];
    sin_table = new[j.n];
    for (int k = 0; k < j.n; k++) begin
      angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(j.n);
      cos_table[k] = $cos(angle);
      sin_table[k] = j.inverse ? $sin(angle) : -$sin(angle);
    end
    scale  = 2.0 ** j.exponent;
    signal = 0.0;
    noise  = 0.0;
    for (int k = 0; k < j.n; k++) begin
      xr = 0.0;
      xi = 0.0;
      for (int m = 0; m < j.n; m++) begin
        index = (m * k) % j.n;
        xr += real'(j.in_i[m]) * cos_table[index] - real'(j.in_q[m]) * sin_table[index];
        xi += real'(j.in_i[m]) * sin_table[index] + real'(j.in_q[m]) * cos_table[index];
      end
      er = xr - real'(j.out_i[k]) * scale;
      ei = xi - real'(j.inverse ? -j.out_q[k] : j.out_q[k]) * scale;
      signal += xr * xr + xi * xi;
      noise += er * er + ei * ei;
    end
    return 10.0 * $log10(signal / noise);
  endfunction

  // agents
  job_c load_q[$];
  job_c expect_q[$];
  watch_t read_watch_q[$];
  watch_t write_watch_q[$];
  int drained;
  int drain_target;
  bit backpressure;

  task automatic loader();
    job_c j;
    ppl_port_t port;
    int t;
    watch_t w;
    while (load_q.size() != 0) begin
      j = load_q.pop_front();
      if (backpressure) repeat ($urandom_range(0, 60)) @(posedge clk);

      load_claim_valid <= 1'b1;
      do @(posedge clk); while (!load_claim_ready);
      j.buffer = load_claim_buffer;
      load_claim_valid <= 1'b0;

      for (int k = 0; k < j.n / 8; k++) begin
        port = '0;
        port.buffer = j.buffer;
        for (int l = 0; l < NumLanes; l++) begin
          t = 8 * k + l;
          port.lanes[l].valid = 1'b1;
          port.lanes[l].bank = bank_of(j, t);
          port.lanes[l].offset = OffsetWidth'(t >> 3);
          port.lanes[l].data.i = WordWidth'(j.a_i[t]);
          port.lanes[l].data.q = WordWidth'(j.a_q[t]);
        end
        load_write <= port;
        @(posedge clk);
      end
      load_write <= '0;

      if (backpressure) repeat ($urandom_range(0, 20)) @(posedge clk);
      loaded.job <= j.job;
      loaded.plan <= j.plan;
      loaded.buffer <= j.buffer;
      loaded.peak <= PeakWidth'(j.load_peak);
      loaded_valid <= 1'b1;
      do @(posedge clk); while (!loaded_ready);
      loaded_valid <= 1'b0;
      loaded <= '0;

      j.accept_cycle = cycle;
      expect_q.push_back(j);
      w.groups = j.n / 8;
      w.passes = j.num_passes;
      w.accept_cycle = cycle;
      read_watch_q.push_back(w);
      write_watch_q.push_back(w);
    end
  endtask

  task automatic drainer();
    job_c j;
    ppl_computed_t result;
    ppl_port_t port;
    int pending[$];
    int issued;
    int got;
    int k;
    int wrong;
    longint wi, wq;
    while (drained < drain_target) begin
      computed_ready <= backpressure ? ($urandom_range(0, 3) == 0) : 1'b1;
      @(posedge clk);
      if (!(computed_valid && computed_ready)) continue;
      computed_ready <= 1'b0;
      result = computed;
      if (expect_q.size() == 0) begin
        check(0, "result without a job");
        continue;
      end
      j = expect_q.pop_front();

      check(result.job == j.job && result.plan == j.plan, $sformatf(
            "job %0d descriptor and plan carried through", j.id));
      check(result.exponent == ExpWidth'(j.exponent), $sformatf(
            "job %0d exponent %0d expected %0d", j.id, result.exponent, j.exponent));
      check(result.peak == PeakWidth'(j.peak), $sformatf(
            "job %0d peak %0h expected %0h", j.id, result.peak, j.peak));
      check(result.sat_count == SatWidth'(j.sat), $sformatf(
            "job %0d sat_count %0d expected %0d", j.id, result.sat_count, j.sat));
      check((j.num_passes % 2 == 1) ? result.buffer != j.buffer : result.buffer == j.buffer,
            $sformatf(
            "job %0d result buffer %0d after %0d passes from buffer %0d",
            j.id,
            result.buffer,
            j.num_passes,
            j.buffer
            ));

      // read the result back in storage order
      issued = 0;
      got = 0;
      wrong = 0;
      pending.delete();
      while (got < j.n / 8) begin
        port = '0;
        if (issued < j.n / 8) begin
          port.buffer = result.buffer;
          for (int l = 0; l < NumLanes; l++) begin
            port.lanes[l].valid  = 1'b1;
            port.lanes[l].bank   = bank_of(j, 8 * issued + l);
            port.lanes[l].offset = OffsetWidth'(issued);
          end
          pending.push_back(issued);
          issued++;
        end
        drain_read <= port;
        @(posedge clk);
        if (drain_rdata.valid != '0) begin
          k = pending.pop_front();
          got++;
          for (int l = 0; l < NumLanes; l++) begin
            wi = longint'(drain_rdata.data[l].i);
            wq = longint'(drain_rdata.data[l].q);
            if (wi != j.out_i[8*k+l] || wq != j.out_q[8*k+l]) begin
              if (wrong < 4) begin
                $display("  job %0d word %0d is (%0d, %0d), expected (%0d, %0d)", j.id, 8 * k + l,
                         wi, wq, j.out_i[8*k+l], j.out_q[8*k+l]);
              end
              wrong++;
            end
          end
        end
      end
      drain_read <= '0;
      check(wrong == 0, $sformatf(
            "job %0d (N = %0d, mode %s, pattern %s) words, %0d wrong",
            j.id,
            j.n,
            j.mode.name(),
            j.pattern.name(),
            wrong
            ));

      drain_release_valid  <= 1'b1;
      drain_release_buffer <= result.buffer;
      @(posedge clk);
      drain_release_valid <= 1'b0;
      drained++;
    end
    computed_ready <= 1'b0;
  endtask

  // read and write schedule
  watch_t read_job;
  watch_t write_job;
  bit read_active;
  bit read_had_job;
  int read_pass;
  int read_count;
  longint last_read;
  bit write_active;
  int write_pass;
  int write_count;
  longint pass_end_write;
  bit done_next;
  int turnaround_min;
  int turnaround_max;
  int turnaround_checked;
  int boundaries;
  int boundaries_checked;
  int stalls;
  int event_errors;
  int busy_errors;
  int dst_errors;
  bit claimed_once;
  int credit_stalls;

  task automatic watch();
    bit any_read;
    bit any_write;
    bit want_pass_start;
    bit want_job_start;
    bit want_last_read;
    bit want_last_write;
    bit want_done;
    int gap;
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        read_active = 0;
        read_had_job = 0;
        write_active = 0;
        done_next = 0;
        claimed_once = 0;
        continue;
      end
      any_read  = 0;
      any_write = 0;
      for (int l = 0; l < NumLanes; l++) begin
        any_read |= compute_read.lanes[l].valid;
        any_write |= compute_write.lanes[l].valid;
      end
      want_pass_start = 0;
      want_job_start = 0;
      want_last_read = 0;
      want_last_write = 0;
      want_done = done_next;
      done_next = 0;

      if (any_read) begin
        if (!read_active) begin
          if (read_watch_q.size() == 0) begin
            check(0, "read without an accepted job");
          end else begin
            read_job = read_watch_q.pop_front();
          end
          read_active = 1;
          read_pass = 0;
          read_count = 0;
          want_job_start = 1;
          want_pass_start = 1;
          if (read_had_job) begin
            boundaries++;
            if (read_job.accept_cycle + AcceptLead <= last_read) begin
              boundaries_checked++;
              check(cycle == last_read + 1, $sformatf(
                    "job boundary gap of %0d cycles", cycle - last_read - 1));
            end
          end
        end else if (read_count == 0) begin
          want_pass_start = 1;
          gap = int'(cycle - last_read);
          if (turnaround_checked == 0 || gap < turnaround_min) turnaround_min = gap;
          if (turnaround_checked == 0 || gap > turnaround_max) turnaround_max = gap;
          turnaround_checked++;
          check(gap == Turnaround, $sformatf("turnaround %0d, expected %0d", gap, Turnaround));
          check(cycle == pass_end_write + 1, $sformatf(
                "first read %0d cycles after the last write of the pass before",
                cycle - pass_end_write
                ));
        end else if (cycle != last_read + 1) begin
          stalls++;
        end
        read_count++;
        last_read = cycle;
        if (read_count == read_job.groups) begin
          want_last_read = 1;
          read_count = 0;
          read_pass++;
          if (read_pass == read_job.passes) begin
            read_active  = 0;
            read_had_job = 1;
          end
        end
      end

      if (any_write) begin
        if (!write_active) begin
          if (write_watch_q.size() != 0) write_job = write_watch_q.pop_front();
          write_active = 1;
          write_pass   = 0;
          write_count  = 0;
        end
        write_count++;
        if (write_count == write_job.groups) begin
          want_last_write = 1;
          pass_end_write = cycle;
          write_count = 0;
          write_pass++;
          if (write_pass == write_job.passes) begin
            write_active = 0;
            done_next = 1;
          end
        end
      end

      if (u_compute.pass_start != want_pass_start || u_compute.job_start != want_job_start ||
          u_compute.pass_last_read != want_last_read ||
          u_compute.pass_last_write != want_last_write || u_compute.job_done != want_done) begin
        if (event_errors < 4) $display("event mismatch at cycle %0d", cycle);
        event_errors++;
      end
      if ((any_read || any_write) && !busy) busy_errors++;
      if (claimed_once && !head_has_dst) dst_errors++;
      if (loaded_valid && !u_compute.job_credit) credit_stalls++;
      if (dst_claim_valid && dst_claim_ready) claimed_once = 1;
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  task automatic reset_agents();
    load_claim_valid <= 1'b0;
    load_write <= '0;
    loaded_valid <= 1'b0;
    loaded <= '0;
    computed_ready <= 1'b0;
    drain_read <= '0;
    drain_release_valid <= 1'b0;
    drain_release_buffer <= '0;
  endtask

  task automatic apply_reset(int cycles);
    rst_n <= 1'b0;
    reset_agents();
    repeat (cycles) begin
      @(posedge clk);
      check(!loaded_ready && !computed_valid && !busy && !dst_claim_valid,
            "handshakes quiet in reset");
    end
    rst_n <= 1'b1;
    load_q.delete();
    expect_q.delete();
    read_watch_q.delete();
    write_watch_q.delete();
  endtask

  // one group of jobs, with a reset after reset_after cycles if that is nonzero
  task automatic run_phase(string name, job_c jobs[$], bit pressure, bit all_back_to_back,
                           int reset_after);
    int checked_before;
    longint start;
    checked_before = boundaries_checked;
    start = cycle;
    load_q = jobs;
    drained = 0;
    drain_target = jobs.size();
    backpressure = pressure;
    fork
      begin
        fork
          begin
            fork
              loader();
              drainer();
            join
          end
          begin
            if (reset_after > 0) begin
              repeat (reset_after) @(posedge clk);
            end else begin
              forever @(posedge clk);
            end
          end
        join_any
        disable fork;
      end
    join
    reset_agents();
    if (reset_after > 0) begin
      $display("%s: reset after %0d cycles with %0d of %0d jobs checked", name, reset_after,
               drained, jobs.size());
      check(drained < jobs.size(), "reset landed in mid-traffic");
      apply_reset(3);
    end else begin
      repeat (4) @(posedge clk);
      check(!busy && !computed_valid, $sformatf("%s: idle once every job is drained", name));
      $display("%s: %0d jobs in %0d cycles, %0d back-to-back job boundaries", name, jobs.size(),
               cycle - start, boundaries_checked - checked_before);
      if (all_back_to_back) begin
        check(boundaries_checked - checked_before == jobs.size() - 1, $sformatf(
              "%s: every job boundary was back to back", name));
      end
    end
  endtask

  initial begin
    job_c jobs[$];
    int   id;
    void'($urandom(Seed));
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    id = 0;
    reset_agents();
    fork
      watch();
    join_none
    apply_reset(4);

    // every size back to back, up then down
    jobs.delete();
    for (int n_log2 = 7; n_log2 <= 12; n_log2++) begin
      jobs.push_back(make_job(id++, n_log2, ModeDynamic, 0, PatGauss));
    end
    for (int n_log2 = 12; n_log2 >= 7; n_log2--) begin
      jobs.push_back(make_job(id++, n_log2, ModeDynamic, n_log2 % 2, PatRandom));
    end
    run_phase("sizes", jobs, 0, 1, 0);

    // the model itself, forward and inverse
    for (int n_log2 = 7; n_log2 <= 9; n_log2++) begin
      for (int k = 0; k < 2; k++) begin
        job_c j;
        real  sqnr;
        j = make_job(id++, n_log2, ModeDynamic, k, PatGauss);
        sqnr = model_sqnr(j);
        $display("model: %.1f dB against a double-precision DFT at N = %0d, inverse %0d", sqnr,
                 j.n, k);
        check(sqnr >= 76.0, "model accuracy");
      end
    end

    // corner inputs
    jobs.delete();
    for (int pattern = PatDc; pattern <= PatWide; pattern++) begin
      for (int k = 0; k < 2; k++) begin
        jobs.push_back(make_job(id++, $urandom_range(7, 12), ModeDynamic, k, pattern_e'(pattern)));
      end
    end
    run_phase("corners", jobs, 0, 0, 0);

    // fixed and unscaled modes, which saturate
    jobs.delete();
    for (int k = 0; k < 8; k++) begin
      jobs.push_back(make_job(
                     id++,
                     $urandom_range(
                         7, 12
                     ),
                     (k % 2) ? ModeFixed : ModeUnscaled,
                     $urandom_range(
                         0, 1
                     ),
                     (k < 4) ? PatRandom : PatDc
                     ));
    end
    run_phase("modes", jobs, 0, 0, 0);

    // random jobs with backpressure on both sides
    jobs.delete();
    for (int k = 0; k < 14; k++) begin
      jobs.push_back(make_job(
                     id++,
                     $urandom_range(
                         7, 12
                     ),
                     ModeDynamic,
                     $urandom_range(
                         0, 1
                     ),
                     pattern_e'($urandom_range(
                         PatRandom, PatWide))
                     ));
    end
    run_phase("backpressure", jobs, 1, 0, 0);

    // reset in mid-pass, then traffic from the first cycle after it
    jobs.delete();
    for (int k = 0; k < 6; k++) begin
      jobs.push_back(make_job(id++, $urandom_range(9, 12), ModeDynamic, 0, PatRandom));
    end
    run_phase("reset", jobs, 0, 0, 2500);
    jobs.delete();
    for (int k = 0; k < 6; k++) begin
      jobs.push_back(make_job(
                     id++, $urandom_range(7, 12), ModeDynamic, $urandom_range(0, 1), PatGauss));
    end
    run_phase("after reset", jobs, 0, 0, 0);

    check(turnaround_checked > 0 && stalls == 0, $sformatf(
          "%0d pass boundaries seen, %0d stalls inside passes", turnaround_checked, stalls));
    check(event_errors == 0, $sformatf("%0d cycles with wrong monitor events", event_errors));
    check(busy_errors == 0, $sformatf("%0d cycles of traffic without busy", busy_errors));
    check(credit_stalls > 0, $sformatf(
          "%0d cycles of a loaded job held back by the result credit", credit_stalls));
    check(dst_errors == 0, $sformatf("%0d cycles without a held destination", dst_errors));
    $display("ButterflyLatency %0d, turnaround %0d to %0d cycles from last read to first read",
             ButterflyLatency, turnaround_min, turnaround_max);
    $display("%0d of %0d job boundaries qualified for the gap check", boundaries_checked,
             boundaries);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("FAIL: watchdog expired after %0d cycles", WatchdogCycles);
    $display("%0d passed, %0d failed", passed, failed + 1);
    $finish;
  end

endmodule
