// Samples travel as int and descriptor fields as wide values, so their upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module ppl_model_tb;
  import ppl_ref_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 32767.0;
  // 10^(-12/20) of full scale in complex rms, split over I and Q
  localparam real GaussianSigma = FullScale * 0.251188643150958 / 1.4142135623730951;
  localparam real GaussianLimit = 76.0;
  localparam real PrecodingGaussianLimit = 72.0;
  localparam real ToneLimit = 70.0;
  localparam real ParsevalLimit = 3.2e-4;
  localparam real ReferenceTolerance = 1.0e-9;
  localparam int GaussianJobs = 3;
  localparam int ToneJobs = 2;
  localparam int ExtremeJobs = 3;
  localparam int KernelTrials = 2000;

  typedef struct {
    int p2;
    int p3;
    int p5;
  } job_size_t;

  ppl_ref_model model;
  job_size_t sizes[$];
  int passed;
  int failed;
  longint unsigned random_state;
  real worst_gaussian[2];
  real worst_tone;

  function automatic void check(bit condition, string what);
    if (condition) passed++;
    else begin
      failed++;
      $display("FAIL %s", what);
    end
  endfunction

  // xorshift64*, so that seeds give the same stimulus on every simulator
  function automatic longint unsigned next_random();
    random_state ^= random_state >> 12;
    random_state ^= random_state << 25;
    random_state ^= random_state >> 27;
    return random_state * 64'h2545_F491_4F6C_DD1D;
  endfunction

  function automatic real uniform();
    return (real'(next_random() >> 11) + 0.5) / 9007199254740992.0;
  endfunction

  function automatic real gaussian();
    return $sqrt(-2.0 * $ln(uniform())) * $cos(2.0 * Pi * uniform());
  endfunction

  function automatic int below(int limit);
    return int'(next_random() % 64'(limit));
  endfunction

  // legal sizes
  function automatic bit legal_size(int p2, int p3, int p5);
    longint size;
    size = (longint'(1) << p2) * (3 ** p3) * (5 ** p5);
    if (p3 == 0 && p5 == 0) return p2 >= 7 && p2 <= 12;
    return size % 12 == 0 && p3 >= 1 && p2 >= 2 && size <= 3240;
  endfunction

  function automatic void list_sizes();
    sizes.delete();
    for (int p2 = 0; p2 < 16; p2++) begin
      for (int p3 = 0; p3 < 8; p3++) begin
        for (int p5 = 0; p5 < 4; p5++) begin
          if (legal_size(p2, p3, p5)) sizes.push_back('{p2: p2, p3: p3, p5: p5});
        end
      end
    end
    sizes.sort() with ((1 << item.p2) * (3 ** item.p3) * (5 ** item.p5));
  endfunction

  function automatic int points(job_size_t shape);
    return (1 << shape.p2) * (3 ** shape.p3) * (5 ** shape.p5);
  endfunction

  function automatic bit precoding(job_size_t shape);
    return shape.p3 != 0;
  endfunction

  function automatic int pass_total(job_size_t shape);
    return (shape.p2 + 2) / 3 + shape.p3 + shape.p5;
  endfunction

  // sum of the exponent gains g over the passes of a dynamic or fixed job
  function automatic int gain_total(job_size_t shape);
    int two_group;
    two_group = 2 * ((shape.p2 + 2) / 3) - ((shape.p2 % 3 == 1) ? 2 : (shape.p2 % 3 == 2) ? 1 : 0);
    return two_group + shape.p3 + shape.p5;
  endfunction

  // samples and descriptors
  function automatic bit [31:0] pack_sample(int i, int q);
    return {16'(q), 16'(i)};
  endfunction

  function automatic int clip16(real v);
    int rounded;
    rounded = int'(v);
    if (rounded > 32767) return 32767;
    if (rounded < -32768) return -32768;
    return rounded;
  endfunction

  function automatic bit [255:0] job_desc(job_size_t shape, bit inverse);
    bit [255:0] desc;
    desc = '0;
    desc[3:0] = 4'(shape.p2);
    desc[6:4] = 3'(shape.p3);
    desc[9:8] = 2'(shape.p5);
    desc[12] = inverse;
    desc[31:16] = 16'h5a17;
    desc[95:32] = 64'h0000_0010_0000_0000;
    desc[159:96] = 64'h0000_0020_0000_0000;
    desc[175:160] = 16'd1;
    desc[191:176] = 16'd1;
    return desc;
  endfunction

  function automatic job_size_t power_of_two(int p2);
    return '{p2: p2, p3: 0, p5: 0};
  endfunction

  function automatic bit [255:0] with_field(bit [255:0] desc, int lsb, int width, bit [63:0] value);
    for (int b = 0; b < width; b++) desc[lsb+b] = value[b];
    return desc;
  endfunction

  function automatic real component(bit [15:0] v);
    return real'(longint'(signed'(v)));
  endfunction

  // direct double-precision dft
  function automatic void reference_dft(bit [31:0] samples[], bit inverse,
                                        output real spectrum_re[], output real spectrum_im[]);
    int size;
    real cosine[];
    real sine[];
    real x_re[];
    real x_im[];
    real sum_re;
    real sum_im;
    real direction;
    int index;
    size = samples.size();
    cosine = new[size];
    sine = new[size];
    x_re = new[size];
    x_im = new[size];
    spectrum_re = new[size];
    spectrum_im = new[size];
    direction = inverse ? 1.0 : -1.0;
    for (int n = 0; n < size; n++) begin
      cosine[n] = $cos(2.0 * Pi * real'(n) / real'(size));
      sine[n]   = direction * $sin(2.0 * Pi * real'(n) / real'(size));
      x_re[n]   = component(samples[n][15:0]);
      x_im[n]   = component(samples[n][31:16]);
    end
    for (int k = 0; k < size; k++) begin
      sum_re = 0.0;
      sum_im = 0.0;
      index  = 0;
      for (int n = 0; n < size; n++) begin
        sum_re += x_re[n] * cosine[index] - x_im[n] * sine[index];
        sum_im += x_re[n] * sine[index] + x_im[n] * cosine[index];
        index += k;
        if (index >= size) index -= size;
      end
      spectrum_re[k] = sum_re;
      spectrum_im[k] = sum_im;
    end
  endfunction

  // Stockham autosort fft over the prime factors 2, 3 and 5, checked against the direct dft
  // once per size and used for the bulk of the accuracy jobs
  function automatic void reference_fft(bit [31:0] samples[], bit inverse,
                                        output real spectrum_re[], output real spectrum_im[]);
    int size;
    int remaining;
    int factors[$];
    int radix;
    int reach;
    int phase;
    int base;
    int index;
    real cosine[];
    real sine[];
    real x_re[];
    real x_im[];
    real y_re[];
    real y_im[];
    real v_re[5];
    real v_im[5];
    real sum_re;
    real sum_im;
    real direction;
    size = samples.size();
    remaining = size;
    for (int prime = 2; prime <= 5; prime++) begin
      while (remaining % prime == 0) begin
        factors.push_back(prime);
        remaining /= prime;
      end
    end
    if (remaining != 1) $fatal(1, "reference_fft: %0d has a factor above 5", size);

    cosine = new[size];
    sine = new[size];
    x_re = new[size];
    x_im = new[size];
    y_re = new[size];
    y_im = new[size];
    direction = inverse ? 1.0 : -1.0;
    for (int n = 0; n < size; n++) begin
      cosine[n] = $cos(2.0 * Pi * real'(n) / real'(size));
      sine[n]   = direction * $sin(2.0 * Pi * real'(n) / real'(size));
      x_re[n]   = component(samples[n][15:0]);
      x_im[n]   = component(samples[n][31:16]);
    end

    reach = 1;
    foreach (factors[s]) begin
      radix = factors[s];
      for (int j = 0; j < size / radix; j++) begin
        phase = j % reach;
        base  = (j / reach) * reach * radix + phase;
        for (int k = 0; k < radix; k++) begin
          index   = (phase * k * (size / (reach * radix))) % size;
          v_re[k] = x_re[j+k*(size/radix)] * cosine[index] - x_im[j+k*(size/radix)] * sine[index];
          v_im[k] = x_re[j+k*(size/radix)] * sine[index] + x_im[j+k*(size/radix)] * cosine[index];
        end
        for (int q = 0; q < radix; q++) begin
          sum_re = 0.0;
          sum_im = 0.0;
          for (int k = 0; k < radix; k++) begin
            index = ((k * q) % radix) * (size / radix);
            sum_re += v_re[k] * cosine[index] - v_im[k] * sine[index];
            sum_im += v_re[k] * sine[index] + v_im[k] * cosine[index];
          end
          y_re[base+q*reach] = sum_re;
          y_im[base+q*reach] = sum_im;
        end
      end
      x_re  = y_re;
      x_im  = y_im;
      y_re  = new[size];
      y_im  = new[size];
      reach = reach * radix;
    end
    spectrum_re = x_re;
    spectrum_im = x_im;
  endfunction

  function automatic real absolute(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real larger(real a, real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real scale_of(int exponent);
    return $pow(2.0, real'(exponent));
  endfunction

  // sqnr of one result against the reference
  function automatic real sqnr_of(bit [31:0] samples[], bit inverse, ppl_ref_result result);
    real spectrum_re[];
    real spectrum_im[];
    real scale;
    real signal;
    real noise;
    real out_re;
    real out_im;
    reference_fft(samples, inverse, spectrum_re, spectrum_im);
    scale  = scale_of(result.exponent);
    signal = 0.0;
    noise  = 0.0;
    for (int k = 0; k < samples.size(); k++) begin
      out_re = component(result.out[k][15:0]) * scale;
      out_im = component(result.out[k][31:16]) * scale;
      signal += spectrum_re[k] ** 2 + spectrum_im[k] ** 2;
      noise += (out_re - spectrum_re[k]) ** 2 + (out_im - spectrum_im[k]) ** 2;
    end
    return (noise > 0.0) ? 10.0 * $log10(signal / noise) : 999.0;
  endfunction

  function automatic real parseval_of(bit [31:0] samples[], ppl_ref_result result);
    real output_energy;
    real input_energy;
    output_energy = 0.0;
    input_energy  = 0.0;
    for (int k = 0; k < samples.size(); k++) begin
      output_energy += component(result.out[k][15:0]) ** 2 + component(result.out[k][31:16]) ** 2;
      input_energy += component(samples[k][15:0]) ** 2 + component(samples[k][31:16]) ** 2;
    end
    return output_energy * $pow(
        4.0, real'(result.exponent)
    ) / (real'(samples.size()) * input_energy);
  endfunction

  function automatic int unsigned output_peak(ppl_ref_result result);
    int largest;
    int value;
    largest = 0;
    foreach (result.out[k]) begin
      value = int'(signed'(result.out[k][15:0]));
      if (value < 0) value = -value;
      if (value > largest) largest = value;
      value = int'(signed'(result.out[k][31:16]));
      if (value < 0) value = -value;
      if (value > largest) largest = value;
    end
    return unsigned'(largest);
  endfunction

  function automatic string job_name(string kind, job_size_t shape, bit inverse);
    return $sformatf("%s N=%0d %s", kind, points(shape), inverse != 0 ? "inverse" : "forward");
  endfunction

  function automatic bit all_zero_output(ppl_ref_result result);
    foreach (result.out[k]) if (result.out[k] != 0) return 1'b0;
    return 1'b1;
  endfunction

  // common checks of a dynamic job
  function automatic void check_clean(string name, ppl_ref_result result);
    check(result.error == 0, $sformatf("%s error %0d", name, result.error));
    check(result.sat_count == 0, $sformatf("%s SAT_COUNT %0d", name, result.sat_count));
    check(result.peak == output_peak(result) && result.peak <= 32768, $sformatf(
          "%s PEAK %0d, outputs reach %0d", name, result.peak, output_peak(result)));
    check_minimal_shift(name, result);
  endfunction

  // A nonzero dynamic output must reach 16384. Above s_out = -15 the shift one lower clamps
  // hi or lo, and after rounding at s_out that value still has a magnitude of 16384 or more.
  // At s_out = -15 a nonzero word can only be -1, which converts to -32768.
  function automatic void check_minimal_shift(string name, ppl_ref_result result);
    if (result.error != 0 || all_zero_output(result)) return;
    check(result.peak >= 16384, $sformatf(
          "%s PEAK %0d below 16384 at e = %0d", name, result.peak, result.exponent));
  endfunction

  // operators and twiddles
  task automatic run_operators();
    longint rnd_cases[][3] = '{
        '{5, 1, 2},
        '{7, 1, 4},
        '{-5, 1, -2},
        '{-7, 1, -4},
        '{6, 2, 2},
        '{10, 2, 2},
        '{11, 2, 3},
        '{-6, 2, -2},
        '{-10, 2, -2},
        '{-11, 2, -3},
        '{-9, 0, -9},
        '{32768, 16, 0},
        '{98304, 16, 2},
        '{-98304, 16, -2},
        '{-163840, 16, -2},
        '{-163841, 16, -3},
        '{49152, 15, 2},
        '{-16384, 15, 0},
        '{24576, 14, 2},
        '{-40960, 14, -2}
    };
    foreach (rnd_cases[c]) begin
      check(ppl_ref_model::rnd(rnd_cases[c][0], int'(rnd_cases[c][1])) == rnd_cases[c][2],
            $sformatf("rnd(%0d, %0d)", rnd_cases[c][0], rnd_cases[c][1]));
    end
    check(ppl_ref_model::sh(-3, -2) == -12, "sh(-3, -2)");
    check(ppl_ref_model::sh(-3, 1) == -2, "sh(-3, 1)");
    check(ppl_ref_model::sh(5, 0) == 5, "sh(5, 0)");
    check(ppl_ref_model::bits(0) == 0, "bits(0)");
    check(ppl_ref_model::bits(1) == 1, "bits(1)");
    check(ppl_ref_model::bits(64'h7ffff) == 19, "bits(0x7ffff)");
    check(ppl_ref_model::bits(64'h10000) == 17, "bits(0x10000)");
    check(ppl_ref_model::mag(-1) == 0, "mag(-1)");
    check(ppl_ref_model::mag(-6) == 5, "mag(-6)");
    check(ppl_ref_model::mag(-524288) == 524287, "mag(-2^19)");
    check(ppl_ref_model::mag(524287) == 524287, "mag(2^19 - 1)");
    check(model.twiddle_re[0] == 65536 && model.twiddle_im[0] == 0, "T(0)");
    check(model.twiddle_re[1024] == 0 && model.twiddle_im[1024] == -65536, "T(1024)");
    check(model.twiddle_re[2048] == -65536 && model.twiddle_im[2048] == 0, "T(2048)");
    check(model.twiddle_re[3072] == 0 && model.twiddle_im[3072] == 65536, "T(3072)");
    check(model.twiddle_re[512] == 46341 && model.twiddle_im[512] == -46341, "T(512)");
    check(model.twiddle_re[1] == 65536 && model.twiddle_im[1] == -101, "T(1)");
    check(model.twiddle_re[683] == 32739 && model.twiddle_im[683] == -56773, "T(683)");

    check(model.twiddle3_re[0] == 65536 && model.twiddle3_im[0] == 0, "T_3(0)");
    check(model.twiddle3_re[1] == 65534 && model.twiddle3_im[1] == -565, "T_3(1)");
    check(model.twiddle3_re[243] == -32768 && model.twiddle3_im[243] == -56756, "T_3(243)");
    check(model.twiddle3_re[364] == -65535 && model.twiddle3_im[364] == -282, "T_3(364)");
    check(model.twiddle3_re[365] == -65535 && model.twiddle3_im[365] == 282, "T_3(365)");
    check(model.twiddle3_re[486] == -32768 && model.twiddle3_im[486] == 56756, "T_3(486)");
    check(model.twiddle5_re[0] == 65536 && model.twiddle5_im[0] == 0, "T_5(0)");
    check(model.twiddle5_re[1] == 65453 && model.twiddle5_im[1] == -3293, "T_5(1)");
    check(model.twiddle5_re[25] == 20252 && model.twiddle5_im[25] == -62328, "T_5(25)");
    check(model.twiddle5_re[50] == -53020 && model.twiddle5_im[50] == -38521, "T_5(50)");
    check(model.twiddle5_re[62] == -65515 && model.twiddle5_im[62] == -1647, "T_5(62)");
    check(model.twiddle5_re[124] == 65453 && model.twiddle5_im[124] == 3293, "T_5(124)");
    check_table("T_3", model.twiddle3_re, model.twiddle3_im);
    check_table("T_5", model.twiddle5_re, model.twiddle5_im);

    check(ppl_ref_pkg::WinogradS3 == nearest(65536.0 * $sin(Pi / 3.0)), "S3");
    check(ppl_ref_pkg::WinogradK2 == nearest(32768.0 * ($cos(2.0 * Pi / 5.0) - $cos(4.0 * Pi / 5.0))
          ), "K2");
    check(ppl_ref_pkg::WinogradS1 == nearest(65536.0 * $sin(2.0 * Pi / 5.0)), "S1");
    check(ppl_ref_pkg::WinogradS12 == nearest(
          65536.0 * ($sin(2.0 * Pi / 5.0) + $sin(4.0 * Pi / 5.0))), "S12");
    check(ppl_ref_pkg::WinogradS1M2 == nearest(
          65536.0 * ($sin(2.0 * Pi / 5.0) - $sin(4.0 * Pi / 5.0))), "S1M2");
  endtask

  function automatic longint nearest(real v);
    return (v < 0.0) ? -longint'($floor(-v + 0.5)) : longint'($floor(v + 0.5));
  endfunction

  // every entry against cos and sin rounded on its own, and the conjugate symmetry
  function automatic void check_table(string name, longint table_re[], longint table_im[]);
    int  size;
    int  wrong;
    int  asymmetric;
    real angle;
    size = table_re.size();
    wrong = 0;
    asymmetric = 0;
    for (int k = 0; k < size; k++) begin
      angle = 2.0 * Pi * real'(k) / real'(size);
      if (table_re[k] != nearest(65536.0 * $cos(angle))) wrong++;
      if (table_im[k] != nearest(-65536.0 * $sin(angle))) wrong++;
      if (k != 0 && (table_re[size-k] != table_re[k] || table_im[size-k] != -table_im[k])) begin
        asymmetric++;
      end
    end
    check(wrong == 0, $sformatf("%s: %0d components differ from direct rounding", name, wrong));
    check(asymmetric == 0, $sformatf("%s: %0d entries break T(M - k) = conj(T(k))", name, asymmetric
          ));
  endfunction

  // Winograd kernels against the scaled dft of their inputs
  // The bound allows the half-unit roundings and the relative error of the 16-bit constants,
  // about 1e-5, over the sum of the input magnitudes. A wrong leg or sign is far above it.
  task automatic run_kernels();
    longint t_re[8];
    longint t_im[8];
    longint z_re[8];
    longint z_im[8];
    real exact_re;
    real exact_im;
    real angle;
    real total;
    real error;
    real bound;
    real worst[2];
    int radix;
    int factor;
    int limit;
    int value;
    int violations[2];
    for (int pick = 0; pick < 2; pick++) begin
      radix = (pick == 0) ? 3 : 5;
      factor = (pick == 0) ? 2 : 4;
      worst[pick] = 0.0;
      violations[pick] = 0;
      for (int trial = 0; trial < KernelTrials; trial++) begin
        random_state = 64'h7000 + 64'(pick * KernelTrials + trial);
        // operands up to 2^17 sqrt(2) + 1 after the twiddle, and small values for rounding
        limit = (trial % 4 == 0) ? 8 : 185364;
        t_re = '{default: 0};
        t_im = '{default: 0};
        total = 0.0;
        for (int m = 0; m < radix; m++) begin
          value   = below(2 * limit + 1) - limit;
          t_re[m] = longint'(value);
          value   = below(2 * limit + 1) - limit;
          t_im[m] = longint'(value);
          total += absolute(real'(t_re[m])) + absolute(real'(t_im[m]));
        end
        ppl_ref_model::kernel(radix, t_re, t_im, z_re, z_im);
        bound = 2.0 + 1.0e-5 * real'(factor) * total;
        for (int k = 0; k < radix; k++) begin
          exact_re = 0.0;
          exact_im = 0.0;
          for (int m = 0; m < radix; m++) begin
            angle = -2.0 * Pi * real'((m * k) % radix) / real'(radix);
            exact_re += real'(t_re[m]) * $cos(angle) - real'(t_im[m]) * $sin(angle);
            exact_im += real'(t_re[m]) * $sin(angle) + real'(t_im[m]) * $cos(angle);
          end
          error = larger(
              absolute(
                  real'(z_re[k]) - real'(factor) * exact_re
              ),
              absolute(
                  real'(z_im[k]) - real'(factor) * exact_im)
          );
          if (error > bound) violations[pick]++;
          worst[pick] = larger(worst[pick], error);
        end
        if (trial == 0) begin
          for (int k = radix; k < 8; k++) begin
            if (z_re[k] != 0 || z_im[k] != 0) violations[pick]++;
          end
        end
      end
      check(violations[pick] == 0, $sformatf(
            "radix-%0d kernel: %0d outputs off %0d * y by more than the bound, worst %0.2f",
            radix,
            violations[pick],
            factor,
            worst[pick]
            ));
    end
    $display("kernels: radix 3 worst |z - 2y| %0.2f, radix 5 worst |z - 4y| %0.2f", worst[0],
             worst[1]);

    // exact cases
    t_re = '{default: 0};
    t_im = '{default: 0};
    t_re[0] = 5;
    t_im[0] = -7;
    ppl_ref_model::kernel(3, t_re, t_im, z_re, z_im);
    check(
        z_re[0] == 10 && z_im[0] == -14 && z_re[1] == 10 && z_im[1] == -14 && z_re[2] == 10 &&
          z_im[2] == -14,
        "radix-3 kernel of an impulse");
    ppl_ref_model::kernel(5, t_re, t_im, z_re, z_im);
    check(z_re[0] == 20 && z_im[4] == -28 && z_re[2] == 20 && z_im[3] == -28,
          "radix-5 kernel of an impulse");
    for (int m = 0; m < 5; m++) begin
      t_re[m] = -131072;
      t_im[m] = 131071;
    end
    ppl_ref_model::kernel(5, t_re, t_im, z_re, z_im);
    check(
        z_re[0] == -2621440 && z_im[0] == 2621420 && z_re[1] == 0 && z_im[1] == 0 &&
          z_re[4] == 0 && z_im[4] == 0,
        "radix-5 kernel of dc");
    ppl_ref_model::kernel(3, t_re, t_im, z_re, z_im);
    check(z_re[0] == -786432 && z_im[0] == 786426 && z_re[1] == 0 && z_im[2] == 0,
          "radix-3 kernel of dc");
  endtask

  // size list and descriptor checks
  function automatic void check_code(string name, bit [255:0] desc, bit fetch_error,
                                     int unsigned code);
    ppl_ref_result result;
    bit [31:0] samples[];
    int unsigned size;
    size = model.size_of(desc);
    samples = new[size];
    foreach (samples[n]) samples[n] = pack_sample(n % 100, -(n % 37));
    result = model.predict(desc, fetch_error, samples);
    check(result.error == code, $sformatf("%s: code %0d, expected %0d", name, result.error, code));
    if (code != 0) begin
      check(
          result.exponent == 0 && result.peak == 0 && result.sat_count == 0 && result.out.size() == 0,
          $sformatf("%s: fields of a failed job are not zero", name));
    end else begin
      check(result.out.size() == size, $sformatf("%s: %0d output words", name, result.out.size()));
    end
  endfunction

  task automatic run_sizes();
    bit [255:0] desc;
    longint size;
    int legal;
    int precoding_sizes;
    bit expected_legal;
    legal = 0;
    precoding_sizes = 0;
    for (int p2 = 0; p2 < 16; p2++) begin
      for (int p3 = 0; p3 < 8; p3++) begin
        for (int p5 = 0; p5 < 4; p5++) begin
          desc = job_desc('{p2: p2, p3: p3, p5: p5}, 1'b0);
          size = (longint'(1) << p2) * (3 ** p3) * (5 ** p5);

          // precoding sizes are 12 * 2^a * 3^b * 5^c
          expected_legal = (p3 == 0 && p5 == 0 && p2 >= 7 && p2 <= 12) ||
              (size % 12 == 0 && p3 >= 1 && p2 >= 2 && size <= 3240);
          check(longint'(model.size_of(desc)) == (expected_legal ? size : 0), $sformatf(
                "size_of P2=%0d P3=%0d P5=%0d is %0d", p2, p3, p5, model.size_of(desc)));
          if (model.size_of(desc) != 0) legal++;
          if (model.size_of(desc) != 0 && p3 != 0) precoding_sizes++;
        end
      end
    end
    check(legal == 59 && precoding_sizes == 53, $sformatf(
          "%0d legal sizes, %0d of them precoding", legal, precoding_sizes));
    check(sizes.size() == 59, $sformatf("%0d sizes in the test list", sizes.size()));
  endtask

  task automatic run_descriptor_checks();
    bit [255:0] good;
    bit [255:0] desc;
    longint unsigned top;
    good = job_desc(power_of_two(7), 1'b0);
    top  = 64'h100_0000_0000;

    foreach (sizes[s]) begin
      check_code(job_name("legal", sizes[s], 1'b1), job_desc(sizes[s], 1'b1), 0, 0);
    end
    check_code("reserved bits of word 0", with_field(with_field(good, 7, 1, 1), 10, 2, 3), 0, 0);
    check_code("dynamic mode ignores word 6", with_field(good, 192, 32, 64'hffff_ffff), 0, 0);
    check_code("word 7 ignored", with_field(good, 224, 32, 64'hdead_beef), 0, 0);

    // fetch
    check_code("fetch error", good, 1, ErrorFetch);
    check_code("fetch error before size", with_field(good, 0, 4, 3), 1, ErrorFetch);

    // size
    check_code("P2=6", with_field(good, 0, 4, 6), 0, ErrorSize);
    check_code("P2=13", with_field(good, 0, 4, 13), 0, ErrorSize);
    check_code("P2=7 P5=1", with_field(good, 8, 2, 1), 0, ErrorSize);
    check_code("P2=1 P3=1", with_field(with_field(good, 0, 4, 1), 4, 3, 1), 0, ErrorSize);
    check_code("P2=3 P3=6", with_field(with_field(good, 0, 4, 3), 4, 3, 6), 0, ErrorSize);
    check_code("P2=4 P3=4 P5=1", with_field(with_field(with_field(good, 0, 4, 4), 4, 3, 4), 8, 2, 1
               ), 0, ErrorSize);
    check_code("size before mode", with_field(with_field(good, 0, 4, 6), 13, 2, 3), 0, ErrorSize);

    // mode
    check_code("mode 3", with_field(good, 13, 2, 3), 0, ErrorMode);
    check_code("mode before schedule", with_field(with_field(good, 13, 2, 3), 192, 32, 64'hf000_0000
               ), 0, ErrorMode);

    // schedule, 128 points have three passes and 4096 points four
    desc = with_field(good, 13, 2, 64'(ModeFixed));
    check_code("fixed, reserved bit 28", with_field(desc, 220, 1, 1), 0, ErrorSchedule);
    check_code("fixed, reserved bit 31", with_field(desc, 223, 1, 1), 0, ErrorSchedule);
    check_code("fixed 128, field 3 set", with_field(desc, 201, 3, 1), 0, ErrorSchedule);
    check_code("fixed 128, field 7 set", with_field(desc, 213, 3, 4), 0, ErrorSchedule);
    check_code("fixed 128, fields 0 to 2 and OUT_SHIFT", with_field(
               with_field(desc, 192, 9, 64'o777), 216, 4, 15), 0, 0);
    check_code("fixed 4096, field 3 set", with_field(with_field(desc, 0, 4, 12), 201, 3, 7), 0, 0);
    check_code("fixed 4096, field 4 set", with_field(with_field(desc, 0, 4, 12), 204, 3, 1), 0,
               ErrorSchedule);
    check_code("fixed 12, field 2 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 1), 198, 3, 1), 0, ErrorSchedule);
    check_code("fixed 12, field 1 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 1), 195, 3, 1), 0, 0);
    check_code("fixed 2916, field 6 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 6), 210, 3, 1), 0, 0);
    check_code("fixed 2916, field 7 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 6), 213, 3, 1), 0, ErrorSchedule);
    check_code("unscaled ignores word 6", with_field(
               with_field(good, 13, 2, 64'(ModeUnscaled)), 192, 32, 64'hffff_ffff), 0, 0);
    check_code("schedule before stride", with_field(with_field(desc, 220, 1, 1), 160, 16, 0), 0,
               ErrorSchedule);

    // stride
    check_code("SRC_STRIDE 0", with_field(good, 160, 16, 0), 0, ErrorStride);
    check_code("DST_STRIDE 0", with_field(good, 176, 16, 0), 0, ErrorStride);
    check_code("stride before address", with_field(with_field(good, 176, 16, 0), 32, 4, 8), 0,
               ErrorStride);

    // address, 128 points at stride 5 span 2540 bytes
    check_code("SRC misaligned", with_field(good, 32, 4, 4), 0, ErrorAddress);
    check_code("DST misaligned", with_field(good, 96, 4, 8), 0, ErrorAddress);
    check_code("input ends at 2^40 - 1", with_field(good, 32, 64, top - 512), 0, 0);
    check_code("input ends at 2^40 + 15", with_field(good, 32, 64, top - 496), 0, ErrorAddress);
    check_code("output ends at 2^40 - 1", with_field(good, 96, 64, top - 512), 0, 0);
    check_code("output ends at 2^40 + 15", with_field(good, 96, 64, top - 496), 0, ErrorAddress);
    check_code("stride 5 input ends at 2^40 - 1", with_field(
               with_field(good, 32, 64, top - 2544), 160, 16, 5), 0, 0);
    check_code("stride 5 input ends at 2^40 + 15", with_field(
               with_field(good, 32, 64, top - 2528), 160, 16, 5), 0, ErrorAddress);
    check_code("stride 5 output ends at 2^40 + 15", with_field(
               with_field(good, 96, 64, top - 2528), 176, 16, 5), 0, ErrorAddress);
    check_code("SRC bit 63", with_field(good, 95, 1, 1), 0, ErrorAddress);
    check_code("SRC near 2^64", with_field(good, 32, 64, 64'hffff_ffff_ffff_fff0), 0, ErrorAddress);
    check_code("DST at 2^40", with_field(good, 96, 64, top), 0, ErrorAddress);
    check_code("fenced, DST at 2^40", with_field(with_field(good, 15, 1, 1), 96, 64, top), 0,
               ErrorAddress);

    // every legal descriptor runs
    check_code("precoding 12", with_field(with_field(good, 0, 4, 2), 4, 3, 1), 0, 0);
    check_code("precoding 3240", with_field(with_field(with_field(good, 0, 4, 3), 4, 3, 4), 8, 2, 1
               ), 0, 0);
    check_code("precoding 12 fixed", with_field(
               with_field(with_field(good, 0, 4, 2), 4, 3, 1), 13, 2, 64'(ModeFixed)), 0, 0);
    check_code("precoding 12 at SRC_STRIDE 3", with_field(
               with_field(with_field(good, 0, 4, 2), 4, 3, 1), 160, 16, 3), 0, 0);
    check_code("fixed", with_field(good, 13, 2, 64'(ModeFixed)), 0, 0);
    check_code("unscaled", with_field(good, 13, 2, 64'(ModeUnscaled)), 0, 0);
    check_code("SRC_STRIDE 2", with_field(good, 160, 16, 2), 0, 0);
    check_code("DST_STRIDE 65535", with_field(good, 176, 16, 65535), 0, 0);
    check_code("SRC_STRIDE 65535 at the top", with_field(
               with_field(good, 160, 16, 65535), 32, 64, top - 4 * 127 * 65535 - 12), 0, 0);
    check_code("SRC_STRIDE 65535 past the top", with_field(
               with_field(good, 160, 16, 65535), 32, 64, top - 4 * 127 * 65535 + 4), 0,
               ErrorAddress);
    check_code("FENCE", with_field(good, 15, 1, 1), 0, 0);
    check_code("precoding unscaled", with_field(
               with_field(with_field(good, 0, 4, 5), 4, 3, 2), 13, 2, 64'(ModeUnscaled)), 0, 0);
    check_code("precoding 2916 fixed", with_field(
               with_field(
                   with_field(with_field(good, 0, 4, 2), 4, 3, 6), 13, 2, 64'(ModeFixed)
               ),
               192,
               21,
               64'o1234567
               ), 0, 0);
    check_code("fixed 128, field 3 set", with_field(
               with_field(good, 13, 2, 64'(ModeFixed)), 201, 3, 1), 0, ErrorSchedule);
  endtask

  // the fft reference against the direct dft, once per size and direction
  task automatic run_reference();
    bit [31:0] samples[];
    real direct_re[];
    real direct_im[];
    real fast_re[];
    real fast_im[];
    real error;
    real energy;
    foreach (sizes[s]) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        random_state = 64'h8000 + 64'(s * 2 + inverse);
        samples = new[points(sizes[s])];
        foreach (samples[n]) samples[n] = pack_sample(below(65536) - 32768, below(65536) - 32768);
        reference_dft(samples, 1'(inverse), direct_re, direct_im);
        reference_fft(samples, 1'(inverse), fast_re, fast_im);
        error  = 0.0;
        energy = 0.0;
        foreach (direct_re[k]) begin
          error += (direct_re[k] - fast_re[k]) ** 2 + (direct_im[k] - fast_im[k]) ** 2;
          energy += direct_re[k] ** 2 + direct_im[k] ** 2;
        end
        check($sqrt(error / energy) <= ReferenceTolerance, $sformatf(
              "%s: fft and direct dft differ by %0.3e relative",
              job_name(
                  "reference", sizes[s], 1'(inverse)
              ),
              $sqrt(
                  error / energy
              )
              ));
      end
    end
  endtask

  // impulses and dc against their exact spectra
  // The radix-3 and radix-5 stores round 6x or 20x down by 4 or 8 at every pass, where the
  // power-of-two stores divide 8x by 4 exactly, so precoding sizes are allowed 2 lsb.
  function automatic void check_single_bin(string name, bit [31:0] samples[], int bin,
                                           ppl_ref_result result);
    real bound;
    real scale;
    real expected_re;
    real expected_im;
    real error_re;
    real error_im;
    int  stray;
    scale = scale_of(result.exponent);
    expected_re = 0.0;
    expected_im = 0.0;
    foreach (samples[n]) begin
      if (n % 2 == 1 && bin != 0) begin
        expected_re -= component(samples[n][15:0]);
        expected_im -= component(samples[n][31:16]);
      end else begin
        expected_re += component(samples[n][15:0]);
        expected_im += component(samples[n][31:16]);
      end
    end
    stray = 0;
    foreach (result.out[k]) if (k != bin && result.out[k] != 0) stray++;
    check(stray == 0, $sformatf("%s, %0d nonzero bins besides bin %0d", name, stray, bin));
    error_re = absolute(component(result.out[bin][15:0]) * scale - expected_re) / scale;
    error_im = absolute(component(result.out[bin][31:16]) * scale - expected_im) / scale;
    bound = (samples.size() % 3 == 0) ? 2.0 : 1.0;
    check(error_re <= bound && error_im <= bound, $sformatf(
          "%s bin %0d is off by (%0.2f, %0.2f) lsb at e = %0d",
          name,
          bin,
          error_re,
          error_im,
          result.exponent
          ));
  endfunction

  // worst and rms error of an impulse job, in output lsb per component
  function automatic void impulse_error(bit [31:0] samples[], bit inverse, int position,
                                        ppl_ref_result result, output real worst, output real rms);
    real scale;
    real angle;
    real a;
    real b;
    real expected_re;
    real expected_im;
    real error_re;
    real error_im;
    int  size;
    size = samples.size();
    scale = scale_of(result.exponent);
    a = component(samples[position][15:0]);
    b = component(samples[position][31:16]);
    worst = 0.0;
    rms = 0.0;
    foreach (result.out[k]) begin
      angle = (inverse ? 2.0 : -2.0) * Pi * real'((longint'(position) * k) % longint'(size)) / real'(size);
      expected_re = a * $cos(angle) - b * $sin(angle);
      expected_im = a * $sin(angle) + b * $cos(angle);
      error_re = component(result.out[k][15:0]) - expected_re / scale;
      error_im = component(result.out[k][31:16]) - expected_im / scale;
      worst = larger(worst, larger(absolute(error_re), absolute(error_im)));
      rms += error_re ** 2 + error_im ** 2;
    end
    rms = $sqrt(rms / real'(2 * size));
  endfunction

  task automatic run_exact_spectra();
    bit [31:0] samples[];
    ppl_ref_result result;
    int levels_i[4] = '{32767, -32768, 1, -3};
    int levels_q[4] = '{32767, -32768, -1, 12345};
    real error;
    real rms;
    real worst[2];
    real worst_rms[2];
    int position;
    int size;
    int zero_exponent;
    int kind;
    string name;
    bit uniform_output;
    worst = '{default: 0.0};
    worst_rms = '{default: 0.0};
    foreach (sizes[s]) begin
      size = points(sizes[s]);
      kind = int'(precoding(sizes[s]));
      for (int inverse = 0; inverse < 2; inverse++) begin
        // Zero input keeps b at 0, so every pass shifts left by 17 and the output by 15.
        samples = new[size];
        foreach (samples[n]) samples[n] = 0;
        result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
        name   = job_name("zero input", sizes[s], 1'(inverse));
        check_clean(name, result);
        zero_exponent = gain_total(sizes[s]) - 17 * pass_total(sizes[s]) - 15;
        check(all_zero_output(result) && result.peak == 0 && result.exponent == zero_exponent,
              $sformatf(
              "%s e %0d (expected %0d) PEAK %0d", name, result.exponent, zero_exponent, result.peak
              ));

        for (int level = 0; level < 4; level++) begin
          samples = new[size];

          // dc
          foreach (samples[n]) samples[n] = pack_sample(levels_i[level], levels_q[level]);
          result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
          name = job_name($sformatf("dc (%0d, %0d)", levels_i[level], levels_q[level]), sizes[s],
                          1'(inverse));
          check_clean(name, result);
          check_single_bin(name, samples, 0, result);

          // impulse at index 0
          foreach (samples[n]) samples[n] = 0;
          samples[0] = pack_sample(levels_i[level], levels_q[level]);
          result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
          name = job_name(
              $sformatf(
                  "impulse (%0d, %0d) at 0", levels_i[level], levels_q[level]
              ),
              sizes[s],
              1'(inverse)
          );
          check_clean(name, result);
          uniform_output = 1'b1;
          foreach (result.out[k]) if (result.out[k] != result.out[0]) uniform_output = 1'b0;
          check(uniform_output, $sformatf("%s, output bins differ", name));
          impulse_error(samples, 1'(inverse), 0, result, error, rms);
          check(error <= 1.0, $sformatf("%s error %0.3f lsb", name, error));

          // impulses elsewhere
          for (int trial = 0; trial < 3; trial++) begin
            random_state = 64'h3000 + 64'(s * 64 + inverse * 16 + level * 4 + trial);
            position = (trial == 0) ? size - 1 : below(size);
            foreach (samples[n]) samples[n] = 0;
            samples[position] = pack_sample(levels_i[level], levels_q[level]);
            result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
            name = job_name(
                $sformatf(
                    "impulse (%0d, %0d) at %0d", levels_i[level], levels_q[level], position
                ),
                sizes[s],
                1'(inverse)
            );
            check_clean(name, result);
            // Every bin of an impulse carries rounding from all passes, which reaches about
            // 3 lsb and 1.05 lsb rms. A twiddle or ordering fault costs hundreds of lsb instead.
            impulse_error(samples, 1'(inverse), position, result, error, rms);
            check(error <= 4.0 && rms <= 1.25, $sformatf(
                  "%s error %0.3f lsb, rms %0.3f lsb", name, error, rms));
            worst[kind] = larger(worst[kind], error);
            worst_rms[kind] = larger(worst_rms[kind], rms);
          end
        end

        // alternating sign
        foreach (samples[n]) begin
          samples[n] = (n % 2 == 0) ? pack_sample(32767, -32767) : pack_sample(-32767, 32767);
        end
        result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
        name   = job_name("alternating (32767, -32767)", sizes[s], 1'(inverse));
        check_clean(name, result);
        check_single_bin(name, samples, size / 2, result);
      end
    end
    $display("impulses away from index 0, power of two: worst error %0.3f lsb, worst rms %0.3f lsb",
             worst[0], worst_rms[0]);
    $display("impulses away from index 0, precoding: worst error %0.3f lsb, worst rms %0.3f lsb",
             worst[1], worst_rms[1]);
  endtask

  // corners that must not saturate
  task automatic run_corners();
    bit [31:0] samples[];
    ppl_ref_result result;
    int size;
    string name;
    foreach (sizes[s]) begin
      size = points(sizes[s]);
      for (int inverse = 0; inverse < 2; inverse++) begin
        for (int corner = 0; corner < 9 + ExtremeJobs; corner++) begin
          samples = new[size];
          foreach (samples[n]) samples[n] = 0;
          random_state = 64'h4000 + 64'(s * 64 + inverse * 16 + corner);
          case (corner)
            0: begin
              foreach (samples[n]) samples[n] = pack_sample(-32768, -32768);
              name = "dc (-32768, -32768)";
            end
            1: begin
              foreach (samples[n]) samples[n] = pack_sample(32767, -32768);
              name = "dc (32767, -32768)";
            end
            2: begin
              foreach (samples[n]) begin
                samples[n] = (n % 2 == 0) ? pack_sample(-32768, -32768) : pack_sample(32767, 32767);
              end
              name = "alternating (-32768, -32768)";
            end
            3: begin
              foreach (samples[n]) begin
                samples[n] = (n % 2 == 0) ? pack_sample(32767, -32768) : pack_sample(-32768, 32767);
              end
              name = "alternating (32767, -32768)";
            end
            4: begin
              samples[size-1] = pack_sample(-32768, -32768);
              name = "impulse (-32768, -32768) at the last index";
            end
            5: begin
              samples[size-1] = pack_sample(32767, -32768);
              name = "impulse (32767, -32768) at the last index";
            end
            6: begin
              samples[0] = pack_sample(0, 16384);
              samples[size/2] = pack_sample(0, 16384);
              name = $sformatf("x[0] = x[%0d] = (0, 16384)", size / 2);
            end
            7: begin
              samples[0] = pack_sample(0, 16384);
              name = "x[0] = (0, 16384)";
            end
            8: begin
              foreach (samples[n]) samples[n] = pack_sample(below(65536) - 32768, -32768);
              name = "random I, Q = -32768";
            end
            default: begin
              foreach (samples[n]) begin
                samples[n] = pack_sample(next_random() % 2 != 0 ? 32767 : -32768,
                                         next_random() % 2 != 0 ? 32767 : -32768);
              end
              name = $sformatf("random full-scale corners %0d", corner - 9);
            end
          endcase
          result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
          check_clean(job_name(name, sizes[s], 1'(inverse)), result);
        end
      end
    end
  endtask

  // gaussian accuracy
  task automatic run_gaussian();
    bit [31:0] samples[];
    ppl_ref_result result;
    real sqnr;
    real parseval;
    real limit;
    real worst_sqnr;
    real worst_parseval;
    string name;
    worst_gaussian = '{default: 999.0};
    $display("gaussian input, %0.1f rms per component, %0d jobs per case", GaussianSigma,
             GaussianJobs);
    $display("     N  direction  min SQNR dB  limit  max |parseval-1|");
    foreach (sizes[s]) begin
      limit = precoding(sizes[s]) ? PrecodingGaussianLimit : GaussianLimit;
      for (int inverse = 0; inverse < 2; inverse++) begin
        worst_sqnr = 999.0;
        worst_parseval = 0.0;
        for (int job = 0; job < GaussianJobs; job++) begin
          random_state = 64'h1000 + 64'(s * 16 + inverse * 4 + job);
          samples = new[points(sizes[s])];
          foreach (samples[n]) begin
            samples[n] =
                pack_sample(clip16(gaussian() * GaussianSigma), clip16(gaussian() * GaussianSigma));
          end
          result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
          name   = job_name($sformatf("gaussian %0d", job), sizes[s], 1'(inverse));
          check_clean(name, result);
          if (result.error != 0) continue;
          sqnr = sqnr_of(samples, 1'(inverse), result);
          parseval = parseval_of(samples, result);
          check(sqnr >= limit, $sformatf("%s SQNR %0.2f dB", name, sqnr));
          check(absolute(parseval - 1.0) <= ParsevalLimit, $sformatf(
                "%s parseval ratio %0.6f", name, parseval));
          if (sqnr < worst_sqnr) worst_sqnr = sqnr;
          if (absolute(parseval - 1.0) > worst_parseval) worst_parseval = absolute(parseval - 1.0);
        end
        if (worst_sqnr < worst_gaussian[precoding(sizes[s])]) begin
          worst_gaussian[precoding(sizes[s])] = worst_sqnr;
        end
        $display("%6d  %-9s  %11.2f  %5.0f  %16.2e", points(sizes[s]),
                 inverse != 0 ? "inverse" : "forward", worst_sqnr, limit, worst_parseval);
      end
    end
  endtask

  // full-scale bin-centred tones
  task automatic run_tones();
    bit [31:0] samples[];
    ppl_ref_result result;
    real sqnr;
    real angle;
    real worst;
    int bin;
    int size;
    string name;
    worst_tone = 999.0;
    $display("full-scale bin-centred tones, %0d jobs per case", ToneJobs);
    $display("     N  direction  min SQNR dB");
    foreach (sizes[s]) begin
      size = points(sizes[s]);
      for (int inverse = 0; inverse < 2; inverse++) begin
        worst = 999.0;
        for (int job = 0; job < ToneJobs; job++) begin
          random_state = 64'h2000 + 64'(s * 16 + inverse * 4 + job);
          bin = below(size);
          samples = new[size];
          foreach (samples[n]) begin
            angle = 2.0 * Pi * real'((longint'(bin) * n) % longint'(size)) / real'(size);
            samples[n] =
                pack_sample(clip16(FullScale * $cos(angle)), clip16(FullScale * $sin(angle)));
          end
          result = model.predict(job_desc(sizes[s], 1'(inverse)), 1'b0, samples);
          name   = job_name($sformatf("tone at bin %0d", bin), sizes[s], 1'(inverse));
          check_clean(name, result);
          if (result.error != 0) continue;
          sqnr = sqnr_of(samples, 1'(inverse), result);
          check(sqnr >= ToneLimit, $sformatf("%s SQNR %0.2f dB", name, sqnr));
          if (sqnr < worst) worst = sqnr;
        end
        if (worst < worst_tone) worst_tone = worst;
        $display("%6d  %-9s  %11.2f", size, inverse != 0 ? "inverse" : "forward", worst);
      end
    end
  endtask

  // Only leg 0 of every butterfly is nonzero for an impulse at sample 0, so each pass maps the
  // common value v to rnd(f * sat_18(sh(v, s)), h), with f = 2 for radix 3 and 4 for radix 5.
  function automatic longint impulse_value(job_size_t shape, int mode, bit [23:0] shifts,
                                           longint value, output int gain);
    int radices[$];
    int shift;
    int factor;
    int store;
    gain = 0;
    if (shape.p2 % 3 == 1) radices.push_back(2);
    if (shape.p2 % 3 == 2) radices.push_back(4);
    for (int p = 0; p < shape.p2 / 3; p++) radices.push_back(8);
    for (int p = 0; p < shape.p3; p++) radices.push_back(3);
    for (int p = 0; p < shape.p5; p++) radices.push_back(5);
    foreach (radices[p]) begin
      shift  = (mode == ModeFixed) ? int'(shifts[3*p+:3]) : 0;
      factor = (radices[p] == 3) ? 2 : (radices[p] == 5) ? 4 : 1;
      case (radices[p])
        2: store = 0;
        4: store = (mode == ModeFixed) ? 1 : 0;
        8: store = (mode == ModeFixed) ? 2 : 0;
        3: store = (mode == ModeFixed) ? 2 : 1;
        default: store = (mode == ModeFixed) ? 3 : 2;
      endcase
      if (mode == ModeFixed) gain += shift + ((radices[p] == 8) ? 2 : (radices[p] == 2) ? 0 : 1);
      value = ppl_ref_model::sh(value, shift);
      if (value > 131071) value = 131071;
      if (value < -131072) value = -131072;
      value = ppl_ref_model::rnd(factor * value, store);
    end
    return value;
  endfunction

  // fixed schedules of every length against the impulse closed form
  task automatic run_impulse_schedules();
    bit [31:0] samples[];
    bit [255:0] desc;
    bit [23:0] shifts;
    ppl_ref_result result;
    longint want_i;
    longint want_q;
    int gain;
    int out_shift;
    int mode;
    int bad;
    string name;
    foreach (sizes[s]) begin
      for (int trial = 0; trial < 4; trial++) begin
        random_state = 64'h9000 + 64'(s * 4 + trial);
        mode = (trial == 3) ? ModeUnscaled : ModeFixed;
        shifts = '0;
        for (int p = 0; p < pass_total(sizes[s]); p++)
        shifts[3*p+:3] = 3'(below(trial == 0 ? 2 : 8));
        out_shift = below(trial == 0 ? 2 : 16);
        samples   = new[points(sizes[s])];
        foreach (samples[n]) samples[n] = 0;
        samples[0] = pack_sample(below(65536) - 32768, below(65536) - 32768);
        desc = with_field(job_desc(sizes[s], 1'(trial % 2)), 13, 2, 64'(mode));
        desc = with_field(with_field(desc, 192, 24, 64'(shifts)), 216, 4, 64'(out_shift));
        result = model.predict(desc, 1'b0, samples);

        want_i = impulse_value(sizes[s], mode, shifts, longint'(signed'(samples[0][15:0])), gain);
        want_q = impulse_value(sizes[s], mode, shifts, longint'(signed'(samples[0][31:16])), gain);
        if (mode == ModeUnscaled) out_shift = 0;
        want_i = ppl_ref_model::sh(want_i, out_shift);
        want_q = ppl_ref_model::sh(want_q, out_shift);
        if (want_i > 32767) want_i = 32767;
        if (want_q > 32767) want_q = 32767;
        bad = 0;
        foreach (result.out[k]) begin
          if (result.out[k] != {16'(want_q), 16'(want_i)}) bad++;
        end
        name = job_name(
            $sformatf(
                "%s impulse, shifts %0o out %0d",
                (mode == ModeFixed) ? "fixed" : "unscaled",
                shifts,
                out_shift
            ),
            sizes[s],
            1'(trial % 2)
        );
        check(
            result.error == 0 && bad == 0 && result.exponent == gain + out_shift &&
              result.sat_count == 0,
            $sformatf(
            "%s: %0d bins differ from (%0d, %0d), e %0d (expected %0d), SAT_COUNT %0d",
            name,
            bad,
            want_i,
            want_q,
            result.exponent,
            gain + out_shift,
            result.sat_count
            ));
      end
    end
  endtask

  // fixed and unscaled arithmetic
  task automatic run_fixed_and_unscaled();
    bit [31:0] samples[];
    bit [255:0] desc;
    ppl_ref_result result;
    real sqnr;
    real error;
    real sigma;
    int size;
    int expected_exponent;
    int out_shift;
    string name;
    $display("fixed and unscaled modes");
    $display("     N  direction  unscaled SQNR dB  fixed SQNR dB  unscaled full-scale SAT_COUNT");
    foreach (sizes[s]) begin
      size = points(sizes[s]);
      for (int inverse = 0; inverse < 2; inverse++) begin
        samples = new[size];
        $write("%6d  %-9s", size, inverse != 0 ? "inverse" : "forward");

        // unscaled, 4096 rms per output component so that nothing clamps
        random_state = 64'h5000 + 64'(s * 4 + inverse);
        sigma = 4096.0 / $sqrt(real'(size));
        foreach (samples[n]) begin
          samples[n] = pack_sample(clip16(gaussian() * sigma), clip16(gaussian() * sigma));
        end
        desc   = with_field(job_desc(sizes[s], 1'(inverse)), 13, 2, 64'(ModeUnscaled));
        result = model.predict(desc, 1'b0, samples);
        name   = job_name("unscaled gaussian", sizes[s], 1'(inverse));
        check(result.error == 0 && result.exponent == 0 && result.sat_count == 0, $sformatf(
              "%s error %0d e %0d SAT_COUNT %0d",
              name,
              result.error,
              result.exponent,
              result.sat_count
              ));
        sqnr = sqnr_of(samples, 1'(inverse), result);
        // no accuracy limit applies without scaling, 40 dB only rejects a wrong transform
        check(sqnr >= 40.0, $sformatf("%s SQNR %0.2f dB", name, sqnr));
        $write("  %16.2f", sqnr);

        // unscaled impulse at index 0 comes out unchanged in every bin
        foreach (samples[n]) samples[n] = 0;
        samples[0] = pack_sample(-32768, 32767);
        result = model.predict(desc, 1'b0, samples);
        impulse_error(samples, 1'(inverse), 0, result, error, sqnr);
        name = job_name("unscaled impulse", sizes[s], 1'(inverse));
        check(error == 0.0 && result.sat_count == 0, $sformatf(
              "%s error %0.3f SAT_COUNT %0d", name, error, result.sat_count));

        // fixed, no pass shift
        random_state = 64'h6000 + 64'(s * 4 + inverse);
        foreach (samples[n]) begin
          samples[n] =
              pack_sample(clip16(gaussian() * GaussianSigma), clip16(gaussian() * GaussianSigma));
        end
        out_shift = 0;
        desc = with_field(
            with_field(
                job_desc(sizes[s], 1'(inverse)), 13, 2, 64'(ModeFixed)
            ),
            216,
            4,
            64'(out_shift)
        );
        result = model.predict(desc, 1'b0, samples);
        expected_exponent = gain_total(sizes[s]) + out_shift;
        name = job_name("fixed gaussian", sizes[s], 1'(inverse));
        check(result.error == 0 && result.exponent == expected_exponent && result.sat_count == 0,
              $sformatf(
              "%s error %0d e %0d (expected %0d) SAT_COUNT %0d",
              name,
              result.error,
              result.exponent,
              expected_exponent,
              result.sat_count
              ));
        sqnr = sqnr_of(samples, 1'(inverse), result);
        check(sqnr >= 60.0, $sformatf("%s SQNR %0.2f dB", name, sqnr));
        $write("  %13.2f", sqnr);

        // fixed, a first shift of 7 removes inputs below 64
        foreach (samples[n]) samples[n] = pack_sample(below(127) - 63, below(127) - 63);
        result = model.predict(with_field(desc, 192, 3, 7), 1'b0, samples);
        check(all_zero_output(result
              ) && result.peak == 0 && result.exponent == expected_exponent + 7, $sformatf(
              "%s first shift 7 leaves nonzero output or e %0d", name, result.exponent));

        // full scale saturates without scaling
        foreach (samples[n]) begin
          samples[n] = pack_sample(next_random() % 2 != 0 ? 32767 : -32768,
                                   next_random() % 2 != 0 ? 32767 : -32768);
        end
        result = model.predict(
            with_field(job_desc(sizes[s], 1'(inverse)), 13, 2, 64'(ModeUnscaled)), 1'b0, samples);
        check(result.sat_count > 0 && result.sat_count <= 65535 && result.peak >= 32767, $sformatf(
              "%s unscaled full scale SAT_COUNT %0d PEAK %0d", name, result.sat_count, result.peak
              ));
        $display("  %29d", result.sat_count);
      end
    end

    // unscaled full-scale dc
    samples = new[4096];
    foreach (samples[n]) samples[n] = pack_sample(32767, -32768);
    result = model.predict(with_field(job_desc(power_of_two(12), 1'b0), 13, 2, 64'(ModeUnscaled)),
                           1'b0, samples);
    check(result.sat_count > 0, $sformatf("unscaled dc SAT_COUNT %0d", result.sat_count));
    samples = new[3240];
    foreach (samples[n]) samples[n] = pack_sample(32767, -32768);
    result = model.predict(
        with_field(
            job_desc('{p2: 3, p3: 4, p5: 1}, 1'b1), 13, 2, 64'(ModeUnscaled)
        ),
        1'b0,
        samples
    );
    check(result.sat_count > 0, $sformatf("unscaled dc N=3240 SAT_COUNT %0d", result.sat_count));
  endtask

  // file mode for the accuracy harness, one "job P2 P3 P5 INVERSE" line and N sample lines a job
  task automatic run_files(string input_path, string output_path);
    int input_file;
    int output_file;
    job_size_t shape;
    int inverse;
    int i_value;
    int q_value;
    int jobs;
    bit [31:0] samples[];
    ppl_ref_result result;
    input_file = $fopen(input_path, "r");
    if (input_file == 0) $fatal(1, "cannot open %s", input_path);
    output_file = $fopen(output_path, "w");
    if (output_file == 0) $fatal(1, "cannot open %s", output_path);
    jobs = 0;
    while ($fscanf(
        input_file, " job %d %d %d %d", shape.p2, shape.p3, shape.p5, inverse
    ) == 4) begin
      if (!legal_size(shape.p2, shape.p3, shape.p5)) begin
        $fatal(1, "job %0d: P2 %0d P3 %0d P5 %0d is not a legal size", jobs, shape.p2, shape.p3,
               shape.p5);
      end
      samples = new[points(shape)];
      foreach (samples[n]) begin
        if ($fscanf(input_file, " %d %d", i_value, q_value) != 2) begin
          $fatal(1, "job %0d: sample %0d missing", jobs, n);
        end
        samples[n] = pack_sample(i_value, q_value);
      end
      result = model.predict(job_desc(shape, 1'(inverse)), 1'b0, samples);
      $fdisplay(output_file, "job %0d %0d %0d %0d", result.error, result.exponent, result.peak,
                result.sat_count);
      foreach (result.out[k]) begin
        i_value = int'(signed'(result.out[k][15:0]));
        q_value = int'(signed'(result.out[k][31:16]));
        $fdisplay(output_file, "%0d %0d", i_value, q_value);
      end
      jobs++;
    end
    $fclose(input_file);
    $fclose(output_file);
    $display("%0d jobs written to %s", jobs, output_path);
  endtask

  initial begin
    string input_path;
    string output_path;
    model  = new();
    passed = 0;
    failed = 0;
    list_sizes();
    if ($value$plusargs("IN=%s", input_path)) begin
      if (!$value$plusargs("OUT=%s", output_path)) $fatal(1, "+IN needs +OUT");
      run_files(input_path, output_path);
      $finish;
    end

    run_operators();
    run_kernels();
    run_sizes();
    run_descriptor_checks();
    run_reference();
    run_exact_spectra();
    run_corners();
    run_gaussian();
    run_tones();
    run_fixed_and_unscaled();
    run_impulse_schedules();
    $display("lowest gaussian SQNR %0.2f dB at powers of two, %0.2f dB at precoding sizes",
             worst_gaussian[0], worst_gaussian[1]);
    $display("lowest bin-centred tone SQNR %0.2f dB", worst_tone);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
