class ppl_sat_model extends ppl_ref_pkg::ppl_ref_model;
  function int unsigned events();
    return sat_events;
  endfunction
endclass

class ppl_test_sat_count extends ppl_tb_test;
  ppl_sat_model model = new();

  function new(ppl_tb_env env);
    super.new("sat_count", env);
  endfunction

  // Full-scale random signs clamp the most conversions of every stimulus tried, over a
  // quarter of all operand, store and output conversions at 4,096 points.
  function ppl_tb_job saturating(ppl_tb_size_t size, bit inverse);
    ppl_tb_job job = env.gen.legal_size(size, inverse, "zero");
    job.desc.mode = ModeUnscaled;
    for (int unsigned n = 0; n < job.span_size(); n++) begin
      ppl_sample_t sample;
      sample.i = env.rng.chance(50) ? -16'sd32768 : 16'sd32767;
      sample.q = env.rng.chance(50) ? -16'sd32768 : 16'sd32767;
      env.mem.write_word(job.src_sample_addr(n), sample);
    end
    job.stimulus = "full-scale random signs";
    return job;
  endfunction

  function int unsigned events_of(ppl_tb_job job);
    ppl_ref_pkg::ppl_ref_result result;
    bit [31:0] samples[];
    samples = new[job.span_size()];
    foreach (samples[n]) samples[n] = env.mem.read_word(job.src_sample_addr(n));
    result = model.predict(job.desc, 0, samples);
    return model.events();
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_fault fault;
    ppl_tb_job second[$];
    int unsigned largest = 0;
    longint unsigned addr;
    env.setup_rings(4, 4);
    env.sw.enable();

    // back to back, so a count that leaks into the next job shows
    jobs.push_back(saturating(ppl_tb_sizes::make(12), 0));
    jobs.push_back(saturating(ppl_tb_sizes::make(12), 1));
    jobs.push_back(env.gen.legal(12, 0, "uniform"));
    jobs.push_back(saturating(ppl_tb_sizes::make(3, 4, 1), 1));
    jobs.push_back(saturating(ppl_tb_sizes::make(10, 1), 0));
    jobs.push_back(saturating(ppl_tb_sizes::make(3, 1, 3), 1));
    jobs.push_back(saturating(ppl_tb_sizes::make(12), 1));
    env.sw.run_jobs(jobs);
    expect_success(jobs);

    foreach (jobs[k]) begin
      int unsigned events = events_of(jobs[k]);
      $display("sat_count: %s, %0d saturation events, SAT_COUNT %0d", jobs[k].describe(), events,
               jobs[k].sat_count);
      if (jobs[k].desc.mode == ModeUnscaled)
        fail_if(events == 0, $sformatf("%s: no saturation event", jobs[k].describe()));
      if (events > largest) largest = events;
    end

    // a B error on the output keeps the count valid
    jobs.delete();
    env.mem.set_random(env.rng);
    jobs.push_back(saturating(ppl_tb_sizes::make(12), env.rng.chance(50)));
    addr  = jobs[0].dst_low() + 16 * env.rng.range(0, jobs[0].out_beats() - 1);
    fault = new(1, addr, addr + 16);
    env.mem.add_fault(fault);
    jobs.push_back(saturating(ppl_tb_sizes::make(2, 6), env.rng.chance(50)));
    env.sw.run_jobs(jobs);
    fail_if(jobs[0].final_error() != ErrDrain, $sformatf(
            "%s: ended with code %0d, expected DRAIN", jobs[0].describe(), jobs[0].final_error()));
    fail_if(jobs[0].sat_count == 0, $sformatf("%s: no saturation predicted", jobs[0].describe()));
    second.push_back(jobs[1]);
    expect_success(second);

    // the largest count must set bit 14 of the field
    $display("sat_count: at most %0d saturation events in one job", largest);
    fail_if(largest < 16384, $sformatf(
            "at most %0d saturation events in one job, below 16,384", largest));
  endtask
endclass
