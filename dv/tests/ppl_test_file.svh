class ppl_test_file extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("file", env);
  endfunction

  task body();
    string in_path;
    string out_path;
    int in_file;
    int out_file;
    ppl_tb_job jobs[$];

    if (!$value$plusargs("IN=%s", in_path) || !$value$plusargs("OUT=%s", out_path)) begin
      ppl_tb_log::error("file test needs +IN=<path> and +OUT=<path>");
      return;
    end
    in_file = $fopen(in_path, "r");
    if (in_file == 0) begin
      ppl_tb_log::error($sformatf("cannot open %s", in_path));
      return;
    end

    // job <p2> <p3> <p5> <inverse>, then one "<i> <q>" line per sample
    while (!$feof(
        in_file
    )) begin
      int p2;
      int p3;
      int p5;
      int inverse;
      int i;
      int q;
      ppl_tb_job job;
      if ($fscanf(in_file, " job %d %d %d %d", p2, p3, p5, inverse) != 4) break;
      job = env.gen.legal_size(ppl_tb_sizes::make(p2, p3, p5), inverse != 0, "zero", 8 * MaxN);
      job.stimulus = "file";
      for (int unsigned n = 0; n < job.full_size(); n++) begin
        ppl_sample_t sample;
        if ($fscanf(in_file, " %d %d", i, q) != 2) begin
          ppl_tb_log::error($sformatf(
                            "%s: sample %0d of job %0d unreadable", in_path, n, jobs.size()));
          $fclose(in_file);
          return;
        end
        sample.i = 16'(i);
        sample.q = 16'(q);
        if (n < MaxN) env.mem.write_word(job.src_sample_addr(n), sample);
      end
      jobs.push_back(job);
    end
    $fclose(in_file);
    if (jobs.size() == 0) begin
      ppl_tb_log::error($sformatf("%s holds no job", in_path));
      return;
    end

    env.setup_rings(6, 6);
    env.sw.enable();
    env.sw.run_jobs(jobs, 8);

    out_file = $fopen(out_path, "w");
    if (out_file == 0) begin
      ppl_tb_log::error($sformatf("cannot write %s", out_path));
      return;
    end
    foreach (jobs[k]) begin
      ppl_cpl_t record = jobs[k].record_bits;
      // int casts work around a Verilator formatting fault on packed struct fields
      $fdisplay(out_file, "job %0d %0d %0d %0d", int'(record.error), int'(record.exponent),
                int'(record.peak), int'(record.sat_count));
      if (record.error != 0) continue;
      for (int unsigned n = 0; n < jobs[k].span_size(); n++) begin
        ppl_sample_t sample = env.mem.read_word(jobs[k].dst_sample_addr(n));
        $fdisplay(out_file, "%0d %0d", int'(sample.i), int'(sample.q));
      end
    end
    $fclose(out_file);
    $display("file: %0d jobs from %s written to %s", jobs.size(), in_path, out_path);
  endtask
endclass
