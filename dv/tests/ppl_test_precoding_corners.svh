class ppl_test_precoding_corners extends ppl_tb_test;
  real tolerance_fraction = 1.0 / 1024.0;
  real worst_ratio = 0.0;

  function new(ppl_tb_env env);
    super.new("precoding_corners", env);
  endfunction

  // closed-form DFT of each corner input
  function void exact_bin(ppl_tb_job job, int unsigned k, output real re, output real im);
    real n = real'(job.full_size());
    real angle = 2.0 * 3.14159265358979323846 * real'(k) / n;
    re = 0.0;
    im = 0.0;
    if (job.inverse()) angle = -angle;
    case (job.stimulus)
      "dc":
      if (k == 0) begin
        re = n * 32767.0;
        im = n * 32767.0;
      end
      "dc_negative":
      if (k == 0) begin
        re = -n * 32768.0;
        im = -n * 32768.0;
      end
      "alternate":
      if (k == 0) begin
        re = -n / 2.0;
        im = -n / 2.0;
      end else if (real'(k) == n / 2.0) begin
        re = n / 2.0 * 65535.0;
        im = -n / 2.0 * 65535.0;
      end
      "impulse_last": begin
        re = 32767.0 * $cos(angle) + 32768.0 * $sin(angle);
        im = 32767.0 * $sin(angle) - 32768.0 * $cos(angle);
      end
      default: $fatal(1, "no closed form for %s", job.stimulus);
    endcase
  endfunction

  // the prediction scaled by 2^e must lie close to the exact transform
  function void check_shape(ppl_tb_job job);
    real scale = 2.0 ** real'(int'(job.exponent));
    real peak = 0.0;
    real limit;
    real re;
    real im;
    if (job.expected.size() != job.span_size()) return;
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      exact_bin(job, k, re, im);
      if ($sqrt(re * re + im * im) > peak) peak = $sqrt(re * re + im * im);
    end
    limit = peak * tolerance_fraction + scale;
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      real distance;
      exact_bin(job, k, re, im);
      distance = $sqrt((real'(job.expected[k].i) * scale - re) ** 2 +
                       (real'(job.expected[k].q) * scale - im) ** 2);
      if (distance / limit > worst_ratio) worst_ratio = distance / limit;
      if (distance > limit) begin
        ppl_tb_log::error($sformatf(
                          "%s: reference sample %0d is (%0d, %0d) * 2^%0d, exact (%.1f, %.1f)",
                          job.describe(),
                          k,
                          int'(job.expected[k].i),
                          int'(job.expected[k].q),
                          int'(job.exponent),
                          re,
                          im
                          ));
        return;
      end
    end
  endfunction

  task body();
    ppl_tb_size_q sizes = env.gen.precoding_sizes;
    string stimuli[4] = '{"dc", "dc_negative", "alternate", "impulse_last"};
    ppl_tb_job jobs[$];
    env.setup_rings(5, 5);
    env.sw.enable();

    foreach (stimuli[s])
      foreach (sizes[k])
        for (int inverse = 0; inverse < 2; inverse++)
          jobs.push_back(env.gen.legal_size(sizes[k], inverse[0], stimuli[s]));
    env.gen.shuffle(jobs);
    env.sw.run_jobs(jobs, 6);
    expect_success(jobs);
    foreach (jobs[k]) check_shape(jobs[k]);
    $display("precoding_corners: largest distance from the exact transform is %.3f of the limit",
             worst_ratio);
  endtask
endclass
