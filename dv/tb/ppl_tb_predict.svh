class ppl_tb_predict;
  static ppl_ref_pkg::ppl_ref_model model;

  static function void run(ppl_tb_job job);
    ppl_ref_pkg::ppl_ref_result result;
    bit [31:0] samples[];
    if (model == null) model = new();

    samples = new[job.samples.size()];
    foreach (samples[n]) samples[n] = job.samples[n];
    result = model.predict(job.desc, job.fetch_error, samples);

    // the descriptor checks are written twice, and the two must agree
    if (result.error != int'(job.fetch_error ? ErrFetch : job.check_error))
      ppl_tb_log::error($sformatf(
                        "%s: reference model gives code %0d, testbench checks %0d",
                        job.describe(),
                        result.error,
                        job.check_error
                        ));

    job.expected.delete();
    job.exponent = 0;
    job.peak = 0;
    job.sat_count = 0;
    if (result.error != 0) return;
    job.exponent = 8'(result.exponent);
    job.peak = 16'(result.peak);
    job.sat_count = 16'(result.sat_count);
    foreach (result.out[k]) job.expected.push_back(result.out[k]);
  endfunction
endclass
