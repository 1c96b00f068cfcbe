module tb_compute;
  import ppl_pkg::*;

  localparam int Turnaround = PoolReadLatency + ButterflyLatency + 1;
  localparam int AcceptLead = 8;
  localparam int Seed = 20261;
  localparam longint WatchdogCycles = 2_000_000;
  localparam longint KernelK = 46341;
  localparam longint KernelS3 = 56756;
  localparam longint KernelK2 = 36636;
  localparam longint KernelS1 = 62328;
  localparam longint KernelS12 = 100850;
  localparam longint KernelS1M2 = 23807;
  localparam int MaxPrecoding = 3240;
  localparam int TwiddleBits = 16;
  localparam int OperandBits = 18;
  localparam int WordBits = 20;

  // Planned counts: the jobs of every phase but the reset, six result checks on each, and the
  // checks of the size list and of the model against a double-precision DFT. The design checks
  // outside the reset phase are planned from each phase's jobs before it runs (see run_phase).
  // Two kinds are held to a floor. A job boundary is gap-checked only when the next job was
  // accepted AcceptLead cycles before the last read, which the design's accept timing decides.
  // Only the eleven boundaries of the back-to-back size sweep are planned. The reset phase
  // stops after a fixed number of cycles, and its checks depend on how far the design got. Its
  // plan is the reset landing, the three cycles in reset and one pass boundary, because the
  // 3,240-point job loads in 405 cycles and its first pass reads 405 groups.
  localparam int JobsPlanned = 12 + 2 * 9 + 2 * 7 + 10 + 16 + 6;
  localparam int ResultChecksPlanned = 6 * JobsPlanned;
  localparam int ModelChecksPlanned = 1 + 3 * 2 + 6 * 2;
  localparam int GapChecksPlanned = 11;
  localparam int ResetPhaseChecksPlanned = 1 + 3 + 2;
  localparam int FinalChecks = 5;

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
    int p2;
    int p3;
    int p5;
    int n;
    int num_passes;
    ppl_mode_e mode;
    bit inverse;
    pattern_e pattern;
    logic [ScheduleWidth-1:0] schedule;
    int radix[];
    int offset_span[];
    int length[];
    int group_size[];
    int stride[];
    int table_size[];
    int groups[];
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
    int groups[$];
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
  int jobs_compared;
  int result_checks;
  int model_checks;
  int model_failed;
  int design_checks;
  int design_planned;
  int gap_checks;
  int reset_phase_checks;
  bit in_reset_phase;

  function automatic void tally(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endfunction

  function automatic void check(input bit ok, input string what);
    if (in_reset_phase) reset_phase_checks++;
    else design_checks++;
    tally(ok, what);
  endfunction

  function automatic void gap_check(input bit ok, input string what);
    if (in_reset_phase) reset_phase_checks++;
    else gap_checks++;
    tally(ok, what);
  endfunction

  // the checks of one result
  function automatic void result_check(input bit ok, input string what);
    if (!in_reset_phase) result_checks++;
    check(ok, what);
  endfunction

  // Checks of the testbench and its model alone are counted apart, so they never stand in for
  // a check of the design. A failure still fails the run.
  function automatic void model_check(input bit ok, input string what);
    model_checks++;
    if (!ok) begin
      model_failed++;
      $display("FAIL model: %s", what);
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

  function automatic void twiddle(input int k, input int points, output longint c,
                                  output longint d);
    real angle;
    angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(points);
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

  // -i * (x, y) = (y, -x)
  function automatic void winograd3(input longint ti[8], input longint tq[8], output longint zi[8],
                                    output longint zq[8]);
    longint ui, uq, vi, vq, ci, cq, wi, wq;
    ui = ti[1] + ti[2];
    uq = tq[1] + tq[2];
    vi = ti[1] - ti[2];
    vq = tq[1] - tq[2];
    ci = 2 * ti[0] - ui;
    cq = 2 * tq[0] - uq;
    wi = rnd(KernelS3 * vi, 15);
    wq = rnd(KernelS3 * vq, 15);
    zi[0] = 2 * ti[0] + 2 * ui;
    zq[0] = 2 * tq[0] + 2 * uq;
    zi[1] = ci + wq;
    zq[1] = cq - wi;
    zi[2] = ci - wq;
    zq[2] = cq + wi;
  endfunction

  function automatic void winograd5(input longint ti[8], input longint tq[8], output longint zi[8],
                                    output longint zq[8]);
    longint a1i, a1q, b1i, b1q, a2i, a2q, b2i, b2q;
    longint ai, aq, di, dq, bi, bq, ci, cq;
    longint m2i, m2q, m3i, m3q, m4i, m4q, m5i, m5q;
    longint p1i, p1q, p2i, p2q, q1i, q1q, q2i, q2q;
    a1i = ti[1] + ti[4];
    a1q = tq[1] + tq[4];
    b1i = ti[1] - ti[4];
    b1q = tq[1] - tq[4];
    a2i = ti[2] + ti[3];
    a2q = tq[2] + tq[3];
    b2i = ti[2] - ti[3];
    b2q = tq[2] - tq[3];
    ai = a1i + a2i;
    aq = a1q + a2q;
    di = a1i - a2i;
    dq = a1q - a2q;
    bi = b1i + b2i;
    bq = b1q + b2q;
    m2i = rnd(KernelK2 * di, 14);
    m2q = rnd(KernelK2 * dq, 14);
    m3i = rnd(KernelS1 * bi, 14);
    m3q = rnd(KernelS1 * bq, 14);
    m4i = rnd(KernelS12 * b1i, 14);
    m4q = rnd(KernelS12 * b1q, 14);
    m5i = rnd(KernelS1M2 * b2i, 14);
    m5q = rnd(KernelS1M2 * b2q, 14);
    ci = 4 * ti[0] - ai;
    cq = 4 * tq[0] - aq;
    p1i = ci + m2i;
    p1q = cq + m2q;
    p2i = ci - m2i;
    p2q = cq - m2q;
    q1i = m3i - m5i;
    q1q = m3q - m5q;
    q2i = m4i - m3i;
    q2q = m4q - m3q;
    zi[0] = 4 * ti[0] + 4 * ai;
    zq[0] = 4 * tq[0] + 4 * aq;
    zi[1] = p1i + q1q;
    zq[1] = p1q - q1i;
    zi[4] = p1i - q1q;
    zq[4] = p1q + q1i;
    zi[2] = p2i + q2q;
    zq[2] = p2q - q2i;
    zi[3] = p2i - q2q;
    zq[3] = p2q + q2i;
  endfunction

  // reference passes of one job, unpipelined
  function automatic void predict(job_c j);
    longint ai[], aq[], bi[], bq[];
    longint oi[8], oq[8], ti[8], tq[8], yi[8], yq[8];
    longint c, d, prev_peak;
    int s, g, h, r, span, length, group_size, stride, points, highs, index;

    ai = j.a_i;
    aq = j.a_q;
    bi = new[j.n];
    bq = new[j.n];
    j.exponent = 0;
    j.sat = 0;
    prev_peak = j.load_peak;
    for (int p = 0; p < j.num_passes; p++) begin
      r = j.radix[p];
      span = j.offset_span[p];
      length = j.length[p];
      group_size = j.group_size[p];
      stride = j.stride[p];
      points = j.table_size[p];
      highs = j.n / (stride * group_size);
      unique case (j.mode)
        ModeDynamic: s = dynamic_shift(prev_peak);
        ModeFixed: s = int'(j.schedule[3*p+:3]);
        default: s = 0;
      endcase
      unique case (r)
        2: begin
          g = 0;
          h = 0;
        end
        4: begin
          g = 1;
          h = 1;
        end
        8: begin
          g = 2;
          h = 2;
        end
        3: begin
          g = 1;
          h = 2;
        end
        default: begin
          g = 1;
          h = 3;
        end
      endcase
      if (j.mode == ModeUnscaled) begin
        g = 0;
        h = (r == 3) ? 1 : (r == 5) ? 2 : 0;
      end

      for (int low = 0; low < stride; low++) begin
        for (int high = 0; high < highs; high++) begin
          for (int b = 0; b < group_size; b += length) begin
            for (int jj = 0; jj < span; jj++) begin
              for (int m = 0; m < r; m++) begin
                index = low + stride * (b + m * span + jj + group_size * high);
                oi[m] = sat(sh(ai[index], s), OperandBits, j.sat);
                oq[m] = sat(sh(aq[index], s), OperandBits, j.sat);
                twiddle((m * jj * points / length) % points, points, c, d);
                ti[m] = rnd(oi[m] * c - oq[m] * d, TwiddleBits);
                tq[m] = rnd(oi[m] * d + oq[m] * c, TwiddleBits);
              end
              unique case (r)
                8: radix8(ti, tq, yi, yq);
                3: winograd3(ti, tq, yi, yq);
                5: winograd5(ti, tq, yi, yq);
                default: small_dft(r, ti, tq, yi, yq);
              endcase
              for (int k = 0; k < r; k++) begin
                index = low + stride * (b + k * span + jj + group_size * high);
                bi[index] = sat(rnd(yi[k], h), WordBits, j.sat);
                bq[index] = sat(rnd(yq[k], h), WordBits, j.sat);
              end
            end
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

  // largest and smallest I and Q of the final words
  function automatic ppl_range_t range_of(job_c j);
    ppl_range_t r;
    longint i_max = j.out_i[0], i_min = j.out_i[0], q_max = j.out_q[0], q_min = j.out_q[0];
    for (int t = 1; t < j.n; t++) begin
      if (j.out_i[t] > i_max) i_max = j.out_i[t];
      if (j.out_i[t] < i_min) i_min = j.out_i[t];
      if (j.out_q[t] > q_max) q_max = j.out_q[t];
      if (j.out_q[t] < q_min) q_min = j.out_q[t];
    end
    r.i_max = WordWidth'(i_max);
    r.i_min = WordWidth'(i_min);
    r.q_max = WordWidth'(q_max);
    r.q_min = WordWidth'(q_min);
    return r;
  endfunction

  function automatic int power(int base, int exponent);
    int value = 1;
    repeat (exponent) value *= base;
    return value;
  endfunction

  // group split of a storage index, t = t2 + N2 * t3 + N2 * N3 * t5
  function automatic void split(job_c j, int t, output int t2, output int t3, output int t5);
    int n2 = power(2, j.p2);
    int n3 = power(3, j.p3);
    t2 = t % n2;
    t3 = (t / n2) % n3;
    t5 = t / (n2 * n3);
  endfunction

  // rev_g of a local index over the group's passes
  function automatic int group_reverse(job_c j, int group, int local_index);
    int rest = local_index;
    int n = 0;
    for (int p = 0; p < j.num_passes; p++) begin
      if (j.table_size[p] != ((group == 2) ? 4096 : (group == 3) ? 729 : 125)) continue;
      n += (rest % j.radix[p]) * (j.group_size[p] / j.length[p]);
      rest = rest / j.radix[p];
    end
    return n;
  endfunction

  // input sample that the load places at storage index t
  function automatic int sample_of(job_c j, int t);
    int t2, t3, t5;
    longint n;
    split(j, t, t2, t3, t5);
    n = longint'(group_reverse(j, 2, t2)) * (j.n / power(2, j.p2)) +
        longint'(group_reverse(j, 3, t3)) * (j.n / power(3, j.p3)) +
        longint'(group_reverse(j, 5, t5)) * (j.n / power(5, j.p5));
    return int'(n % j.n);
  endfunction

  // storage index of output sample k
  function automatic int output_index(job_c j, int k);
    int n2 = power(2, j.p2);
    int n3 = power(3, j.p3);
    int n5 = power(5, j.p5);
    return (k % n2) + n2 * (k % n3) + n2 * n3 * (k % n5);
  endfunction

  // bank = (w0 * d0 + radix-8 digits of t2 + odd digit sum) mod 8
  function automatic logic [BankWidth-1:0] bank_of(job_c j, int t);
    int t2, t3, t5;
    int sum;
    split(j, t, t2, t3, t5);
    sum = (8 / j.radix[0]) * (t2 % j.radix[0]);
    t2  = t2 / j.radix[0];
    while (t2 != 0) begin
      sum += t2 % 8;
      t2 = t2 / 8;
    end
    for (int i = 0; i < j.p3; i++) begin
      sum += t3 % 3;
      t3 /= 3;
    end
    for (int i = 0; i < j.p5; i++) begin
      sum += t5 % 5;
      t5 /= 5;
    end
    return BankWidth'(sum % 8);
  endfunction

  function automatic longint sample (input longint v);
    if (v > 32767) return 32767;
    if (v < -32768) return -32768;
    return v;
  endfunction

  function automatic job_c make_job(int id, int p2, int p3, int p5, ppl_mode_e mode, bit inverse,
                                    pattern_e pattern);
    job_c j;
    int   passes2;
    int   first;
    int   n2;
    int   n3;
    int   n5;
    int   p;
    real  angle;
    j = new();
    j.id = id;
    j.p2 = p2;
    j.p3 = p3;
    j.p5 = p5;
    n2 = power(2, p2);
    n3 = power(3, p3);
    n5 = power(5, p5);
    j.n = n2 * n3 * n5;
    passes2 = (p2 + 2) / 3;
    j.num_passes = passes2 + p3 + p5;
    j.mode = mode;
    j.inverse = inverse;
    j.pattern = pattern;
    j.radix = new[j.num_passes];
    j.offset_span = new[j.num_passes];
    j.length = new[j.num_passes];
    j.group_size = new[j.num_passes];
    j.stride = new[j.num_passes];
    j.table_size = new[j.num_passes];
    j.groups = new[j.num_passes];
    first = (p2 % 3 == 1) ? 2 : (p2 % 3 == 2) ? 4 : 8;
    for (p = 0; p < j.num_passes; p++) begin
      if (p < passes2) begin
        j.radix[p] = (p == 0) ? first : 8;
        j.offset_span[p] = (p == 0) ? 1 : j.length[p-1];
        j.group_size[p] = n2;
        j.stride[p] = 1;
        j.table_size[p] = 4096;
      end else if (p < passes2 + p3) begin
        j.radix[p] = 3;
        j.offset_span[p] = (p == passes2) ? 1 : j.length[p-1];
        j.group_size[p] = n3;
        j.stride[p] = n2;
        j.table_size[p] = 729;
      end else begin
        j.radix[p] = 5;
        j.offset_span[p] = (p == passes2 + p3) ? 1 : j.length[p-1];
        j.group_size[p] = n5;
        j.stride[p] = n2 * n3;
        j.table_size[p] = 125;
      end
      j.length[p] = j.offset_span[p] * j.radix[p];
      if (p == 0) j.groups[p] = (j.n + 7) / 8;
      else if (j.radix[p] == 3) j.groups[p] = j.n / 6;
      else if (j.radix[p] == 5) j.groups[p] = j.n / 5;
      else j.groups[p] = j.n / 8;
    end

    // schedule for fixed mode, zero elsewhere
    j.schedule = '0;
    if (mode == ModeFixed) begin
      for (p = 0; p < j.num_passes; p++) begin
        j.schedule[3*p+:3] = 3'($urandom_range(0, 7));
      end
      j.schedule[27:24] = 4'($urandom_range(0, 15));
    end

    // descriptor fields are carried through unchanged
    j.job = '0;
    j.job.seq = SeqWidth'(id);
    j.job.desc_index = RingIndexWidth'($urandom);
    j.job.tag = TagWidth'($urandom);
    j.job.p2 = 4'(p2);
    j.job.p3 = 3'(p3);
    j.job.p5 = 2'(p5);
    j.job.inverse = inverse;
    j.job.mode = mode;
    j.job.src_addr = AddrWidth'({$urandom, $urandom}) & ~AddrWidth'(15);
    j.job.dst_addr = AddrWidth'({$urandom, $urandom}) & ~AddrWidth'(15);
    j.job.src_stride = 1;
    j.job.dst_stride = 1;
    j.job.schedule = j.schedule;
    j.job.error = ErrNone;
    j.plan = ppl_plan_pkg::plan_of(j.job);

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
      j.a_i[t] = j.in_i[sample_of(j, t)];
      j.a_q[t] = inverse ? -j.in_q[sample_of(j, t)] : j.in_q[sample_of(j, t)];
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
      index = output_index(j, k);
      er = xr - real'(j.out_i[index]) * scale;
      ei = xi - real'(j.inverse ? -j.out_q[index] : j.out_q[index]) * scale;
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
    int b;
    watch_t w;
    while (load_q.size() != 0) begin
      j = load_q.pop_front();
      if (backpressure) repeat ($urandom_range(0, 60)) @(posedge clk);

      load_claim_valid <= 1'b1;
      do @(posedge clk); while (!load_claim_ready);
      j.buffer = load_claim_buffer;
      load_claim_valid <= 1'b0;

      for (int k = 0; k < j.groups[0]; k++) begin
        port = '0;
        port.buffer = j.buffer;
        for (int l = 0; l < NumLanes; l++) begin
          t = 8 * k + l;
          if (t >= j.n) continue;
          // the load and drain ports present lane k to bank k
          b = int'(bank_of(j, t));
          port.lanes[b].valid = 1'b1;
          port.lanes[b].bank = BankWidth'(b);
          port.lanes[b].offset = OffsetWidth'(t >> 3);
          port.lanes[b].data.i = WordWidth'(j.a_i[t]);
          port.lanes[b].data.q = WordWidth'(j.a_q[t]);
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
      w.groups.delete();
      foreach (j.groups[p]) w.groups.push_back(j.groups[p]);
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
    int b;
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
      if (!in_reset_phase) jobs_compared++;

      result_check(result.job == j.job && result.plan == j.plan, $sformatf(
                   "job %0d descriptor and plan carried through", j.id));
      result_check(result.exponent == ExpWidth'(j.exponent), $sformatf(
                   "job %0d exponent %0d expected %0d", j.id, result.exponent, j.exponent));
      result_check(result.range == range_of(j), $sformatf(
                   "job %0d range %p expected %p", j.id, result.range, range_of(j)));
      result_check(result.sat_count == SatWidth'(j.sat), $sformatf(
                   "job %0d sat_count %0d expected %0d", j.id, result.sat_count, j.sat));
      result_check((j.num_passes % 2 == 1) ? result.buffer != j.buffer : result.buffer == j.buffer,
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
      while (got < j.groups[0]) begin
        port = '0;
        if (issued < j.groups[0]) begin
          port.buffer = result.buffer;
          for (int l = 0; l < NumLanes; l++) begin
            if (8 * issued + l >= j.n) continue;
            b = int'(bank_of(j, 8 * issued + l));
            port.lanes[b].valid = 1'b1;
            port.lanes[b].bank = BankWidth'(b);
            port.lanes[b].offset = OffsetWidth'(issued);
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
            if (8 * k + l >= j.n) continue;
            b  = int'(bank_of(j, 8 * k + l));
            wi = longint'(drain_rdata.data[b].i);
            wq = longint'(drain_rdata.data[b].q);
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
      result_check(wrong == 0, $sformatf(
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
              gap_check(cycle == last_read + 1, $sformatf(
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
        if (read_count == read_job.groups[read_pass]) begin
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
        if (write_count == write_job.groups[write_pass]) begin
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

    // result checks, two checks a pass boundary, the idle check and the boundary check
    if (reset_after > 0) begin
      in_reset_phase = 1;
    end else begin
      design_planned += 1 + (all_back_to_back ? 1 : 0);
      foreach (jobs[k]) design_planned += 6 + 2 * (jobs[k].num_passes - 1);
    end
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
      in_reset_phase = 0;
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

  // 12, 24, 36, 60, 120, 360, 1536, 2916 and 3240 points as (P2, P3, P5)
  localparam int precoding[9][3] = '{
      '{2, 1, 0},
      '{3, 1, 0},
      '{2, 2, 0},
      '{2, 1, 1},
      '{3, 1, 1},
      '{3, 2, 1},
      '{9, 1, 0},
      '{2, 6, 0},
      '{3, 4, 1}
  };

  typedef int size_key_t[3];
  size_key_t sizes[$];

  function automatic job_c random_job(int id, ppl_mode_e mode, bit inverse, pattern_e pattern);
    size_key_t key;
    key = sizes[$urandom_range(0, sizes.size()-1)];
    return make_job(id, key[0], key[1], key[2], mode, inverse, pattern);
  endfunction

  initial begin
    job_c jobs[$];
    int   id;
    void'($urandom(Seed));
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    jobs_compared = 0;
    result_checks = 0;
    model_checks = 0;
    model_failed = 0;
    design_checks = 0;
    gap_checks = 0;
    reset_phase_checks = 0;
    in_reset_phase = 0;
    id = 0;
    reset_agents();
    fork
      watch();
    join_none
    design_planned = 4 + FinalChecks;
    apply_reset(4);

    for (int p2 = 2; p2 <= 12; p2++) begin
      for (int p3 = 0; p3 <= 7; p3++) begin
        for (int p5 = 0; p5 <= 3; p5++) begin
          automatic int n = power(2, p2) * power(3, p3) * power(5, p5);
          if ((p2 >= 7 && p3 == 0 && p5 == 0) || (p3 >= 1 && n <= MaxPrecoding)) begin
            sizes.push_back('{p2, p3, p5});
          end
        end
      end
    end
    model_check(sizes.size() == 59, $sformatf("%0d legal sizes", sizes.size()));

    // every power of two back to back, up then down
    jobs.delete();
    for (int n_log2 = 7; n_log2 <= 12; n_log2++) begin
      jobs.push_back(make_job(id++, n_log2, 0, 0, ModeDynamic, 0, PatGauss));
    end
    for (int n_log2 = 12; n_log2 >= 7; n_log2--) begin
      jobs.push_back(make_job(id++, n_log2, 0, 0, ModeDynamic, n_log2 % 2, PatRandom));
    end
    run_phase("sizes", jobs, 0, 1, 0);

    // precoding sizes, forward then inverse
    jobs.delete();
    for (int k = 0; k < 2; k++) begin
      foreach (precoding[i]) begin
        jobs.push_back(make_job(
                       id++,
                       precoding[i][0],
                       precoding[i][1],
                       precoding[i][2],
                       ModeDynamic,
                       k,
                       k ? PatRandom : PatGauss
                       ));
      end
    end
    run_phase("precoding", jobs, 0, 0, 0);

    // the model itself, forward and inverse
    for (int n_log2 = 7; n_log2 <= 9; n_log2++) begin
      for (int k = 0; k < 2; k++) begin
        job_c j;
        real  sqnr;
        j = make_job(id++, n_log2, 0, 0, ModeDynamic, k, PatGauss);
        sqnr = model_sqnr(j);
        $display("model: %.1f dB against a double-precision DFT at N = %0d, inverse %0d", sqnr,
                 j.n, k);
        model_check(sqnr >= 76.0, $sformatf("%.1f dB at N = %0d", sqnr, j.n));
      end
    end
    for (int i = 0; i < 6; i++) begin
      for (int k = 0; k < 2; k++) begin
        job_c j;
        real  sqnr;
        j = make_job(id++, precoding[i][0], precoding[i][1], precoding[i][2], ModeDynamic, k,
                     PatGauss);
        sqnr = model_sqnr(j);
        $display("model: %.1f dB against a double-precision DFT at N = %0d, inverse %0d", sqnr,
                 j.n, k);
        model_check(sqnr >= 72.0, $sformatf("%.1f dB at N = %0d", sqnr, j.n));
      end
    end

    // corner inputs
    jobs.delete();
    for (int pattern = PatDc; pattern <= PatWide; pattern++) begin
      for (int k = 0; k < 2; k++) begin
        jobs.push_back(random_job(id++, ModeDynamic, k, pattern_e'(pattern)));
      end
    end
    run_phase("corners", jobs, 0, 0, 0);

    // fixed and unscaled modes, which saturate
    jobs.delete();
    for (int k = 0; k < 10; k++) begin
      jobs.push_back(random_job(
                     id++,
                     (k % 2) ? ModeFixed : ModeUnscaled,
                     $urandom_range(
                         0, 1
                     ),
                     (k < 6) ? PatRandom : PatDc
                     ));
    end
    run_phase("modes", jobs, 0, 0, 0);

    // random jobs with backpressure on both sides
    jobs.delete();
    for (int k = 0; k < 16; k++) begin
      jobs.push_back(
          random_job(
          id++, ModeDynamic, $urandom_range(0, 1), pattern_e'($urandom_range(PatRandom, PatWide))));
    end
    run_phase("backpressure", jobs, 1, 0, 0);

    // reset in mid-pass, then traffic from the first cycle after it
    jobs.delete();
    for (int k = 0; k < 6; k++) begin
      jobs.push_back(
          make_job(
          id++, (k % 2) ? 10 : 3, (k % 2) ? 0 : 4, (k % 2) ? 0 : 1, ModeDynamic, 0, PatRandom));
    end
    run_phase("reset", jobs, 0, 0, 2500);
    jobs.delete();
    for (int k = 0; k < 6; k++) begin
      jobs.push_back(random_job(id++, ModeDynamic, $urandom_range(0, 1), PatGauss));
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
    $display(
        "compute: %0d jobs compared (%0d planned), %0d result checks (%0d planned), %0d design checks (%0d planned), %0d gap checks (%0d planned), %0d reset phase checks (%0d planned), %0d model checks (%0d planned)",
        jobs_compared, JobsPlanned, result_checks, ResultChecksPlanned, design_checks,
        design_planned, gap_checks, GapChecksPlanned, reset_phase_checks, ResetPhaseChecksPlanned,
        model_checks, ModelChecksPlanned);
    $display("%0d passed, %0d failed", passed, failed + model_failed);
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
