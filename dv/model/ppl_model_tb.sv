// Samples travel as int and descriptor fields as wide values, so their upper bits go unused.
/* verilator lint_off UNUSEDSIGNAL */
module ppl_model_tb;
  import ppl_ref_pkg::*;

  localparam real Pi = 3.14159265358979323846;
  localparam real FullScale = 32767.0;
  // 10^(-12/20) of full scale in complex rms, split over I and Q
  localparam real GaussianSigma = FullScale * 0.251188643150958 / 1.4142135623730951;
  localparam real GaussianLimit = 76.0;
  localparam real ToneLimit = 70.0;
  localparam real ParsevalLimit = 3.2e-4;
  localparam int GaussianJobs = 3;
  localparam int ToneJobs = 2;
  localparam int ExtremeJobs = 3;

  ppl_ref_model model;
  int passed;
  int failed;
  longint unsigned random_state;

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

  function automatic bit [255:0] job_desc(int unsigned p2, bit inverse);
    bit [255:0] desc;
    desc = '0;
    desc[3:0] = 4'(p2);
    desc[12] = inverse;
    desc[31:16] = 16'h5a17;
    desc[95:32] = 64'h0000_0010_0000_0000;
    desc[159:96] = 64'h0000_0020_0000_0000;
    desc[175:160] = 16'd1;
    desc[191:176] = 16'd1;
    return desc;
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

  function automatic real absolute(real v);
    return (v < 0.0) ? -v : v;
  endfunction

  function automatic real larger(real a, real b);
    return (a > b) ? a : b;
  endfunction

  function automatic real scale_of(int exponent);
    return $pow(2.0, real'(exponent));
  endfunction

  // sqnr of one result against the dft
  function automatic real sqnr_of(bit [31:0] samples[], bit inverse, ppl_ref_result result);
    real spectrum_re[];
    real spectrum_im[];
    real scale;
    real signal;
    real noise;
    real out_re;
    real out_im;
    reference_dft(samples, inverse, spectrum_re, spectrum_im);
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

  // sum of the store shifts g over the passes
  function automatic int store_shifts(int p2);
    return 2 * ((p2 + 2) / 3) - ((p2 % 3 == 1) ? 2 : (p2 % 3 == 2) ? 1 : 0);
  endfunction

  function automatic string job_name(string kind, int p2, bit inverse);
    return $sformatf("%s N=%0d %s", kind, 1 << p2, inverse != 0 ? "inverse" : "forward");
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
        '{-163841, 16, -3}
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
  endtask

  // gaussian accuracy
  task automatic run_gaussian();
    bit [31:0] samples[];
    ppl_ref_result result;
    real sqnr;
    real parseval;
    real worst_sqnr;
    real worst_parseval;
    string name;
    $display("gaussian input, %0.1f rms per component, %0d jobs per case", GaussianSigma,
             GaussianJobs);
    $display("     N  direction  min SQNR dB  max |parseval-1|");
    for (int p2 = 7; p2 <= 12; p2++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        worst_sqnr = 999.0;
        worst_parseval = 0.0;
        for (int job = 0; job < GaussianJobs; job++) begin
          random_state = 64'h1000 + 64'(p2 * 16 + inverse * 4 + job);
          samples = new[1 << p2];
          foreach (samples[n]) begin
            samples[n] =
                pack_sample(clip16(gaussian() * GaussianSigma), clip16(gaussian() * GaussianSigma));
          end
          result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
          name   = job_name($sformatf("gaussian %0d", job), p2, 1'(inverse));
          check_clean(name, result);
          if (result.error != 0) continue;
          sqnr = sqnr_of(samples, 1'(inverse), result);
          parseval = parseval_of(samples, result);
          check(sqnr >= GaussianLimit, $sformatf("%s SQNR %0.2f dB", name, sqnr));
          check(absolute(parseval - 1.0) <= ParsevalLimit, $sformatf(
                "%s parseval ratio %0.6f", name, parseval));
          if (sqnr < worst_sqnr) worst_sqnr = sqnr;
          if (absolute(parseval - 1.0) > worst_parseval) worst_parseval = absolute(parseval - 1.0);
        end
        $display("%6d  %-9s  %11.2f  %16.2e", 1 << p2, inverse != 0 ? "inverse" : "forward",
                 worst_sqnr, worst_parseval);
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
    string name;
    $display("full-scale bin-centred tones, %0d jobs per case", ToneJobs);
    $display("     N  direction  min SQNR dB");
    for (int p2 = 7; p2 <= 12; p2++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        worst = 999.0;
        for (int job = 0; job < ToneJobs; job++) begin
          random_state = 64'h2000 + 64'(p2 * 16 + inverse * 4 + job);
          bin = below(1 << p2);
          samples = new[1 << p2];
          foreach (samples[n]) begin
            angle = 2.0 * Pi * real'((longint'(bin) * n) % (1 << p2)) / real'(1 << p2);
            samples[n] =
                pack_sample(clip16(FullScale * $cos(angle)), clip16(FullScale * $sin(angle)));
          end
          result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
          name   = job_name($sformatf("tone at bin %0d", bin), p2, 1'(inverse));
          check_clean(name, result);
          if (result.error != 0) continue;
          sqnr = sqnr_of(samples, 1'(inverse), result);
          check(sqnr >= ToneLimit, $sformatf("%s SQNR %0.2f dB", name, sqnr));
          if (sqnr < worst) worst = sqnr;
        end
        $display("%6d  %-9s  %11.2f", 1 << p2, inverse != 0 ? "inverse" : "forward", worst);
      end
    end
  endtask

  // impulses and dc against their exact spectra
  function automatic void check_single_bin(string name, bit [31:0] samples[], int bin,
                                           ppl_ref_result result);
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
    check(error_re <= 1.0 && error_im <= 1.0, $sformatf(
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
      angle = (inverse ? 2.0 : -2.0) * Pi * real'((position * k) % size) / real'(size);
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
    real worst;
    real worst_rms;
    int position;
    int zero_exponent;
    string name;
    bit uniform_output;
    worst = 0.0;
    worst_rms = 0.0;
    for (int p2 = 7; p2 <= 12; p2++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        // Zero input keeps b at 0, so every pass shifts left by 17 and the output by 15.
        samples = new[1 << p2];
        foreach (samples[n]) samples[n] = 0;
        result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
        name   = job_name("zero input", p2, 1'(inverse));
        check_clean(name, result);
        zero_exponent = store_shifts(p2) - 17 * ((p2 + 2) / 3) - 15;
        check(all_zero_output(result) && result.peak == 0 && result.exponent == zero_exponent,
              $sformatf(
              "%s e %0d (expected %0d) PEAK %0d", name, result.exponent, zero_exponent, result.peak
              ));

        for (int level = 0; level < 4; level++) begin
          samples = new[1 << p2];

          // dc
          foreach (samples[n]) samples[n] = pack_sample(levels_i[level], levels_q[level]);
          result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
          name = job_name($sformatf("dc (%0d, %0d)", levels_i[level], levels_q[level]), p2,
                          1'(inverse));
          check_clean(name, result);
          check_single_bin(name, samples, 0, result);

          // impulse at index 0
          foreach (samples[n]) samples[n] = 0;
          samples[0] = pack_sample(levels_i[level], levels_q[level]);
          result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
          name = job_name(
              $sformatf(
                  "impulse (%0d, %0d) at 0", levels_i[level], levels_q[level]
              ),
              p2,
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
            random_state = 64'h3000 + 64'(p2 * 64 + inverse * 16 + level * 4 + trial);
            position = (trial == 0) ? (1 << p2) - 1 : below(1 << p2);
            foreach (samples[n]) samples[n] = 0;
            samples[position] = pack_sample(levels_i[level], levels_q[level]);
            result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
            name = job_name(
                $sformatf(
                    "impulse (%0d, %0d) at %0d", levels_i[level], levels_q[level], position
                ),
                p2,
                1'(inverse)
            );
            check_clean(name, result);
            // Every bin of an impulse carries rounding from all passes, which reaches about
            // 3 lsb. A twiddle or ordering fault costs hundreds of lsb instead.
            impulse_error(samples, 1'(inverse), position, result, error, rms);
            check(error <= 4.0 && rms <= 1.0, $sformatf(
                  "%s error %0.3f lsb, rms %0.3f lsb", name, error, rms));
            worst = larger(worst, error);
            worst_rms = larger(worst_rms, rms);
          end
        end

        // alternating sign
        foreach (samples[n]) begin
          samples[n] = (n % 2 == 0) ? pack_sample(32767, -32767) : pack_sample(-32767, 32767);
        end
        result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
        name   = job_name("alternating (32767, -32767)", p2, 1'(inverse));
        check_clean(name, result);
        check_single_bin(name, samples, 1 << (p2 - 1), result);
      end
    end
    $display("impulses away from index 0: worst error %0.3f lsb, worst rms %0.3f lsb", worst,
             worst_rms);
  endtask

  // corners that must not saturate
  task automatic run_corners();
    bit [31:0] samples[];
    ppl_ref_result result;
    int size;
    string name;
    for (int p2 = 7; p2 <= 12; p2++) begin
      size = 1 << p2;
      for (int inverse = 0; inverse < 2; inverse++) begin
        for (int corner = 0; corner < 8 + ExtremeJobs; corner++) begin
          samples = new[size];
          foreach (samples[n]) samples[n] = 0;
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
              samples[64] = pack_sample(0, 16384);
              name = "x[0] = x[64] = (0, 16384)";
            end
            7: begin
              samples[0] = pack_sample(0, 16384);
              name = "x[0] = (0, 16384)";
            end
            default: begin
              random_state = 64'h4000 + 64'(p2 * 64 + inverse * 16 + corner);
              foreach (samples[n]) begin
                samples[n] = pack_sample(next_random() % 2 != 0 ? 32767 : -32768,
                                         next_random() % 2 != 0 ? 32767 : -32768);
              end
              name = $sformatf("random full-scale corners %0d", corner - 8);
            end
          endcase
          result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
          check_clean(job_name(name, p2, 1'(inverse)), result);
        end
      end
    end
  endtask

  // descriptor checks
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
    int precoding;
    bit expected_legal;
    legal = 0;
    precoding = 0;
    for (int p2 = 0; p2 < 16; p2++) begin
      for (int p3 = 0; p3 < 8; p3++) begin
        for (int p5 = 0; p5 < 4; p5++) begin
          desc = job_desc(p2, 1'b0);
          desc[6:4] = 3'(p3);
          desc[9:8] = 2'(p5);
          size = (longint'(1) << p2) * (3 ** p3) * (5 ** p5);

          // precoding sizes are 12 * 2^a * 3^b * 5^c
          expected_legal = (p3 == 0 && p5 == 0 && p2 >= 7 && p2 <= 12) ||
              (size % 12 == 0 && p3 >= 1 && p2 >= 2 && size <= 3240);
          check(longint'(model.size_of(desc)) == (expected_legal ? size : 0), $sformatf(
                "size_of P2=%0d P3=%0d P5=%0d is %0d", p2, p3, p5, model.size_of(desc)));
          if (model.size_of(desc) != 0) legal++;
          if (model.size_of(desc) != 0 && p3 != 0) precoding++;
        end
      end
    end
    check(legal == 59 && precoding == 53, $sformatf(
          "%0d legal sizes, %0d of them precoding", legal, precoding));
  endtask

  task automatic run_descriptor_checks();
    bit [255:0] good;
    bit [255:0] desc;
    longint unsigned top;
    good = job_desc(7, 1'b0);
    top  = 64'h100_0000_0000;

    for (int p2 = 7; p2 <= 12; p2++)
      check_code($sformatf("legal P2=%0d", p2), job_desc(p2, 1'b1), 0, 0);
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
               with_field(desc, 192, 9, 64'o777), 216, 4, 15), 0, ErrorNotSupported);
    check_code("fixed 4096, field 3 set", with_field(with_field(desc, 0, 4, 12), 201, 3, 7), 0,
               ErrorNotSupported);
    check_code("fixed 4096, field 4 set", with_field(with_field(desc, 0, 4, 12), 204, 3, 1), 0,
               ErrorSchedule);
    check_code("fixed 12, field 2 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 1), 198, 3, 1), 0, ErrorSchedule);
    check_code("fixed 12, field 1 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 1), 195, 3, 1), 0, ErrorNotSupported);
    check_code("fixed 2916, field 6 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 6), 210, 3, 1), 0, ErrorNotSupported);
    check_code("fixed 2916, field 7 set", with_field(
               with_field(with_field(desc, 0, 4, 2), 4, 3, 6), 213, 3, 1), 0, ErrorSchedule);
    check_code("unscaled ignores word 6", with_field(
               with_field(good, 13, 2, 64'(ModeUnscaled)), 192, 32, 64'hffff_ffff), 0,
               ErrorNotSupported);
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
               with_field(good, 32, 64, top - 2544), 160, 16, 5), 0, ErrorNotSupported);
    check_code("stride 5 input ends at 2^40 + 15", with_field(
               with_field(good, 32, 64, top - 2528), 160, 16, 5), 0, ErrorAddress);
    check_code("stride 5 output ends at 2^40 + 15", with_field(
               with_field(good, 96, 64, top - 2528), 176, 16, 5), 0, ErrorAddress);
    check_code("SRC bit 63", with_field(good, 95, 1, 1), 0, ErrorAddress);
    check_code("SRC near 2^64", with_field(good, 32, 64, 64'hffff_ffff_ffff_fff0), 0, ErrorAddress);
    check_code("DST at 2^40", with_field(good, 96, 64, top), 0, ErrorAddress);
    check_code("address before limitation", with_field(with_field(good, 15, 1, 1), 96, 64, top), 0,
               ErrorAddress);

    // current limitations
    check_code("precoding 12", with_field(with_field(good, 0, 4, 2), 4, 3, 1), 0,
               ErrorNotSupported);
    check_code("precoding 3240", with_field(with_field(with_field(good, 0, 4, 3), 4, 3, 4), 8, 2, 1
               ), 0, ErrorNotSupported);
    check_code("fixed", with_field(good, 13, 2, 64'(ModeFixed)), 0, ErrorNotSupported);
    check_code("unscaled", with_field(good, 13, 2, 64'(ModeUnscaled)), 0, ErrorNotSupported);
    check_code("SRC_STRIDE 2", with_field(good, 160, 16, 2), 0, ErrorNotSupported);
    check_code("DST_STRIDE 65535", with_field(good, 176, 16, 65535), 0, ErrorNotSupported);
    check_code("FENCE", with_field(good, 15, 1, 1), 0, ErrorNotSupported);

    // limitations lifted
    model.honour_limitations = 1'b0;
    check_code("fixed, limitations lifted", with_field(good, 13, 2, 64'(ModeFixed)), 0, 0);
    check_code("unscaled, limitations lifted", with_field(good, 13, 2, 64'(ModeUnscaled)), 0, 0);
    check_code("SRC_STRIDE 2, limitations lifted", with_field(good, 160, 16, 2), 0, 0);
    check_code("FENCE, limitations lifted", with_field(good, 15, 1, 1), 0, 0);
    check_code("precoding, limitations lifted", with_field(with_field(good, 0, 4, 2), 4, 3, 1), 0,
               ErrorNotSupported);
    check_code("fixed schedule, limitations lifted", with_field(
               with_field(good, 13, 2, 64'(ModeFixed)), 201, 3, 1), 0, ErrorSchedule);
    model.honour_limitations = 1'b1;
  endtask

  // fixed and unscaled arithmetic
  task automatic run_fixed_and_unscaled();
    bit [31:0] samples[];
    bit [255:0] desc;
    ppl_ref_result result;
    real sqnr;
    real error;
    real sigma;
    int expected_exponent;
    int out_shift;
    string name;
    model.honour_limitations = 1'b0;
    $display("fixed and unscaled modes");
    $display("     N  direction  unscaled SQNR dB  fixed SQNR dB  unscaled full-scale SAT_COUNT");
    for (int p2 = 7; p2 <= 12; p2++) begin
      for (int inverse = 0; inverse < 2; inverse++) begin
        samples = new[1 << p2];
        $write("%6d  %-9s", 1 << p2, inverse != 0 ? "inverse" : "forward");

        // unscaled, 4096 rms per output component so that nothing clamps
        random_state = 64'h5000 + 64'(p2 * 4 + inverse);
        sigma = 4096.0 / $sqrt(real'(1 << p2));
        foreach (samples[n]) begin
          samples[n] = pack_sample(clip16(gaussian() * sigma), clip16(gaussian() * sigma));
        end
        desc   = with_field(job_desc(p2, 1'(inverse)), 13, 2, 64'(ModeUnscaled));
        result = model.predict(desc, 1'b0, samples);
        name   = job_name("unscaled gaussian", p2, 1'(inverse));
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
        name = job_name("unscaled impulse", p2, 1'(inverse));
        check(error == 0.0 && result.sat_count == 0, $sformatf(
              "%s error %0.3f SAT_COUNT %0d", name, error, result.sat_count));

        // fixed, no pass shift
        random_state = 64'h6000 + 64'(p2 * 4 + inverse);
        foreach (samples[n]) begin
          samples[n] =
              pack_sample(clip16(gaussian() * GaussianSigma), clip16(gaussian() * GaussianSigma));
        end
        out_shift = 0;
        desc = with_field(with_field(job_desc(p2, 1'(inverse)), 13, 2, 64'(ModeFixed)), 216, 4,
                          64'(out_shift));
        result = model.predict(desc, 1'b0, samples);
        expected_exponent = store_shifts(p2) + out_shift;
        name = job_name("fixed gaussian", p2, 1'(inverse));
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
        result = model.predict(with_field(job_desc(p2, 1'(inverse)), 13, 2, 64'(ModeUnscaled)),
                               1'b0, samples);
        check(result.sat_count > 0 && result.sat_count <= 65535 && result.peak >= 32767, $sformatf(
              "%s unscaled full scale SAT_COUNT %0d PEAK %0d", name, result.sat_count, result.peak
              ));
        $display("  %29d", result.sat_count);
      end
    end

    // unscaled full-scale dc
    samples = new[4096];
    foreach (samples[n]) samples[n] = pack_sample(32767, -32768);
    result = model.predict(with_field(job_desc(12, 1'b0), 13, 2, 64'(ModeUnscaled)), 1'b0, samples);
    check(result.sat_count > 0, $sformatf("unscaled dc SAT_COUNT %0d", result.sat_count));
    model.honour_limitations = 1'b1;
  endtask

  // file mode for the accuracy harness
  task automatic run_files(string input_path, string output_path);
    int input_file;
    int output_file;
    int p2;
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
        input_file, " job %d %d", p2, inverse
    ) == 2) begin
      if (p2 < 0 || p2 > 15) $fatal(1, "job %0d: P2 %0d out of range", jobs, p2);
      samples = new[1 << p2];
      foreach (samples[n]) begin
        if ($fscanf(input_file, " %d %d", i_value, q_value) != 2) begin
          $fatal(1, "job %0d: sample %0d missing", jobs, n);
        end
        samples[n] = pack_sample(i_value, q_value);
      end
      result = model.predict(job_desc(p2, 1'(inverse)), 1'b0, samples);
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
    if ($value$plusargs("IN=%s", input_path)) begin
      if (!$value$plusargs("OUT=%s", output_path)) $fatal(1, "+IN needs +OUT");
      run_files(input_path, output_path);
      $finish;
    end

    run_operators();
    run_sizes();
    run_descriptor_checks();
    run_exact_spectra();
    run_corners();
    run_gaussian();
    run_tones();
    run_fixed_and_unscaled();
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
