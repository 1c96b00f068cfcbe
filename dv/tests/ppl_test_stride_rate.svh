class ppl_rate_burst;
  longint unsigned addr;
  int unsigned len;
  longint unsigned request_cycle;
  longint unsigned first_data_cycle;
  longint unsigned last_data_cycle;
  longint unsigned response_cycle;
  int unsigned beats;
endclass

class ppl_test_stride_rate extends ppl_tb_test;
  ppl_rate_burst reads_open[$];
  ppl_rate_burst writes_open[$];
  ppl_rate_burst writes_unanswered[$];
  ppl_rate_burst reads_done[$];
  ppl_rate_burst writes_done[$];
  int unsigned early_w_beats;
  longint unsigned early_w_first;
  bit monitoring;

  function new(ppl_tb_env env);
    super.new("stride_rate", env);
  endfunction

  // every handshake of the master port, sampled where the memory model samples it
  task monitor();
    forever begin
      axi_req_t req;
      axi_rsp_t rsp;
      @(negedge env.vif.clk);
      if (!env.vif.rst_n || !monitoring) continue;
      req = env.vif.axi_req;
      rsp = env.vif.axi_rsp;

      if (req.ar_valid && rsp.ar_ready) begin
        ppl_rate_burst burst = new();
        burst.addr = req.ar.addr;
        burst.len = req.ar.len;
        burst.request_cycle = env.vif.cycle;
        reads_open.push_back(burst);
      end

      if (rsp.r_valid && req.r_ready && reads_open.size() > 0) begin
        ppl_rate_burst burst = reads_open[0];
        if (burst.beats == 0) burst.first_data_cycle = env.vif.cycle;
        burst.beats++;
        if (rsp.r.last) begin
          burst.last_data_cycle = env.vif.cycle;
          reads_done.push_back(reads_open.pop_front());
        end
      end

      if (req.aw_valid && rsp.aw_ready) begin
        ppl_rate_burst burst = new();
        burst.addr = req.aw.addr;
        burst.len = req.aw.len;
        burst.request_cycle = env.vif.cycle;
        if (early_w_beats > 0) begin
          burst.beats = early_w_beats;
          burst.first_data_cycle = early_w_first;
          early_w_beats = 0;
        end
        writes_open.push_back(burst);
      end

      if (req.w_valid && rsp.w_ready) begin
        if (writes_open.size() == 0) begin
          if (early_w_beats == 0) early_w_first = env.vif.cycle;
          early_w_beats++;
        end else begin
          ppl_rate_burst burst = writes_open[0];
          if (burst.beats == 0) burst.first_data_cycle = env.vif.cycle;
          burst.beats++;
          if (req.w.last) begin
            burst.last_data_cycle = env.vif.cycle;
            writes_unanswered.push_back(writes_open.pop_front());
          end
        end
      end

      if (rsp.b_valid && req.b_ready && writes_unanswered.size() > 0) begin
        ppl_rate_burst burst = writes_unanswered.pop_front();
        burst.response_cycle = env.vif.cycle;
        writes_done.push_back(burst);
      end
    end
  endtask

  function void select(ppl_rate_burst all[$], longint unsigned low, longint unsigned high,
                       ref ppl_rate_burst picked[$]);
    picked.delete();
    foreach (all[k]) if (all[k].addr >= low && all[k].addr < high) picked.push_back(all[k]);
  endfunction

  // Every failure starts with this name, which does not depend on the seed, so that a run on
  // a fresh seed can be matched against the failure listed as a known issue.
  function string check_name(ppl_tb_job job, string side, int unsigned stride);
    return $sformatf("%s at stride %0d, %0d points", side, stride, job.full_size());
  endfunction

  // Up to stride 4 the bus must carry one beat every cycle from the first data beat to the
  // last, which gives 4 / S samples a cycle.
  function void check_stream(ppl_tb_job job, string side, ppl_rate_burst bursts[$],
                             int unsigned stride, int unsigned beats);
    string check = check_name(job, side, stride);
    longint unsigned window;
    real beat_rate;
    if (bursts.size() == 0) begin
      ppl_tb_log::error($sformatf("%s: no bursts seen (%s)", check, job.describe()));
      return;
    end
    window = bursts[$].last_data_cycle - bursts[0].first_data_cycle + 1;
    beat_rate = real'(beats) / real'(window);
    $display(
        "stride_rate: %s stride %0d, %0d points, %0d beats in %0d cycles, %.3f samples a cycle (%.3f expected)",
        side, stride, job.full_size(), beats, window, real'(job.full_size()) / real'(window),
        real'(job.full_size()) / real'(beats));
    fail_if(beat_rate < 1.0, $sformatf(
            "%s: %0d beats in %0d cycles, below one beat a cycle (%s)",
            check,
            beats,
            window,
            job.describe()
            ));
  endfunction

  // From stride 5 every sample is a burst of its own, and eight in flight give eight samples per
  // round trip. The round trip is the memory's response time plus one cycle for a load, counted
  // on AR, and plus two for an output, counted on W, because the first AWs of an output can run
  // ahead of its data.
  function void check_single(ppl_tb_job job, string side, ppl_rate_burst bursts[$],
                             int unsigned stride);
    string check = check_name(job, side, stride);
    int unsigned count = bursts.size();
    real response = 0.0;
    real round_trip;
    real rate;
    real expected;
    longint unsigned span;
    int unsigned max_outstanding = side == "load" ? DefaultCfg.max_reads : DefaultCfg.max_writes;
    if (count != job.span_size()) begin
      ppl_tb_log::error(
          $sformatf(
          "%s: %0d bursts seen for %0d samples (%s)", check, count, job.span_size(), job.describe()
          ));
      return;
    end
    foreach (bursts[k]) begin
      if (side == "load") response += real'(bursts[k].last_data_cycle - bursts[k].request_cycle);
      else response += real'(bursts[k].response_cycle - bursts[k].last_data_cycle);
    end
    response /= real'(count);
    if (side == "load") begin
      span = bursts[count-1].request_cycle - bursts[max_outstanding-1].request_cycle;
      round_trip = response + 1.0;
    end else begin
      span = bursts[count-1].last_data_cycle - bursts[max_outstanding-1].last_data_cycle;
      round_trip = response + 2.0;
    end
    if (round_trip < real'(max_outstanding)) round_trip = real'(max_outstanding);
    rate = real'(count - max_outstanding) / real'(span);
    expected = real'(max_outstanding) / round_trip;
    $display(
        "stride_rate: %s stride %0d, %0d points, response %.1f cycles, %.4f samples a cycle (%.4f expected)",
        side, stride, job.full_size(), response, rate, expected);
    fail_if(rate < expected * (1.0 - 1e-9), $sformatf(
            "%s: %.4f samples a cycle, below %0d per round trip of %.1f cycles (%s)",
            check,
            rate,
            max_outstanding,
            round_trip,
            job.describe()
            ));
  endfunction

  task measure(ppl_tb_size_t size, int unsigned stride);
    ppl_tb_job jobs[$];
    ppl_rate_burst bursts[$];
    ppl_tb_job job = env.gen.legal_size(size, env.rng.chance(50), "gauss", 0, stride, stride);
    jobs.push_back(job);
    env.sw.wait_idle();
    reads_done.delete();
    writes_done.delete();
    monitoring = 1;
    env.sw.run_jobs(jobs);
    env.sw.wait_idle();
    monitoring = 0;
    expect_success(jobs);

    select(reads_done, job.src_low(), job.src_end(), bursts);
    if (stride <= 4) check_stream(job, "load", bursts, stride, job.in_beats());
    else check_single(job, "load", bursts, stride);
    select(writes_done, job.dst_low(), job.dst_end(), bursts);
    if (stride <= 4) check_stream(job, "output", bursts, stride, job.out_beats());
    else check_single(job, "output", bursts, stride);
  endtask

  task body();
    int unsigned wide[3] = '{5, 64, 65535};
    env.setup_rings(3, 3);
    env.sw.enable();
    env.mem.set_performance();
    fork
      monitor();
    join_none

    measure(ppl_tb_sizes::make(12), 1);
    measure(ppl_tb_sizes::make(10), 1);
    for (int unsigned stride = 2; stride <= 4; stride++)
      measure(ppl_tb_sizes::make(stride == 3 ? 12 : 10), stride);
    foreach (wide[k])
      measure(k == 1 ? ppl_tb_sizes::make(4, 1, 1) : ppl_tb_sizes::make(8), wide[k]);

    // precoding sizes at the same rates
    measure(ppl_tb_sizes::make(3, 4, 1), 1);
    measure(ppl_tb_sizes::make(2, 3, 2), 2);

    // a shorter round trip
    env.mem.latency_min = 20;
    env.mem.latency_max = 20;
    env.mem.b_delay_min = 19;
    env.mem.b_delay_max = 19;
    measure(ppl_tb_sizes::make(11), 1);
    measure(ppl_tb_sizes::make(9), 3);
    measure(ppl_tb_sizes::make(8), 9);
  endtask
endclass
