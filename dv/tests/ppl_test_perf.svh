// dma clients as the top level numbers them
localparam int unsigned PerfReaders = 2;
localparam int unsigned PerfWriters = 2;
localparam int unsigned PerfReadDescriptor = 0;
localparam int unsigned PerfReadLoad = 1;
localparam int unsigned PerfWriteDrain = 0;
localparam int unsigned PerfWriteRecord = 1;

typedef enum int {
  PerfFetchRequest,
  PerfFetchData,
  PerfLoadAccept,
  PerfClaim,
  PerfLoadRequest,
  PerfLoadFirstBeat,
  PerfLoadLastBeat,
  PerfLoaded,
  PerfComputeStart,
  PerfReadStart,
  PerfReadEnd,
  PerfComputed,
  PerfDrainStart,
  PerfDrainRequest,
  PerfDrainFirstBeat,
  PerfDrainLastBeat,
  PerfRelease,
  PerfDrainDone,
  PerfRecordRequest,
  PerfRecordBeat,
  PerfRecordDone
} ppl_perf_event_e;

// first cycle of every event, by descriptor ring index, filled by ppl_tb_perf_monitor
class ppl_perf_timeline;
  static longint unsigned stamps[int unsigned][int unsigned];

  static function void mark(bit [RingIndexWidth-1:0] index, ppl_perf_event_e kind,
                            longint unsigned cycle);
    if (stamps.exists(index) && stamps[index].exists(int'(kind))) return;
    stamps[index][int'(kind)] = cycle;
  endfunction

  static function bit seen(bit [RingIndexWidth-1:0] index, ppl_perf_event_e kind);
    return stamps.exists(index) && stamps[index].exists(int'(kind));
  endfunction

  static function longint unsigned at(bit [RingIndexWidth-1:0] index, ppl_perf_event_e kind);
    return seen(index, kind) ? stamps[index][int'(kind)] : 0;
  endfunction
endclass

class ppl_test_perf extends ppl_tb_test;
  localparam longint unsigned ThroughputBudget = 14000;
  localparam int unsigned SmallJobBudget = 96;
  localparam int unsigned Queued = 8;
  localparam int unsigned StreamJobs = 48;
  localparam int unsigned StageCount = 13;

  string stage_name[StageCount];
  ppl_perf_event_e stage_from[StageCount];
  ppl_perf_event_e stage_to[StageCount];
  int unsigned stage_capacity[StageCount];

  ppl_tb_job all_jobs[$];

  function new(ppl_tb_env env);
    super.new("perf", env);
    define_stage(0, "fetch", PerfFetchRequest, PerfFetchData, 0);
    define_stage(1, "queue wait", PerfFetchData, PerfLoadAccept, 0);
    define_stage(2, "load", PerfLoadAccept, PerfLoaded, DefaultCfg.load_contexts);
    define_stage(3, "load read", PerfLoadRequest, PerfLoadLastBeat, 0);
    define_stage(4, "compute wait", PerfLoaded, PerfComputeStart, 0);
    define_stage(5, "compute reads", PerfReadStart, PerfReadEnd, 1);
    define_stage(6, "compute", PerfComputeStart, PerfComputed, 0);
    define_stage(7, "drain wait", PerfComputed, PerfDrainStart, 0);
    define_stage(8, "drain", PerfDrainStart, PerfDrainLastBeat, 1);
    define_stage(9, "drain response", PerfDrainLastBeat, PerfDrainDone, 0);
    define_stage(10, "completion", PerfDrainDone, PerfRecordBeat, 1);
    define_stage(11, "record response", PerfRecordBeat, PerfRecordDone, 0);
    define_stage(12, "buffer held", PerfClaim, PerfRelease, 0);
  endfunction

  function void define_stage(int k, string name, ppl_perf_event_e from, ppl_perf_event_e to,
                             int unsigned capacity);
    stage_name[k] = name;
    stage_from[k] = from;
    stage_to[k] = to;
    stage_capacity[k] = capacity;
  endfunction

  task body();
    ppl_tb_job jobs[$];
    longint unsigned start;
    longint unsigned cycles;

    env.mem.set_performance();
    env.lite.max_delay = 0;
    env.setup_rings(6, 6);
    env.sw.enable();
    env.sw.cons_batch = Queued;
    env.sw.find = FindByProducer;

    // four 4,096-point FFTs
    for (int unsigned k = 0; k < 4; k++) jobs.push_back(env.gen.legal(12, 0, "gauss"));
    burst(jobs, start);
    cycles = jobs[3].record_b_cycle - start;
    $display("perf four_4096: %0d cycles", cycles);
    timeline("four_4096", jobs, start);

    // throughput target
    jobs.delete();
    for (int unsigned k = 0; k < 4; k++) jobs.push_back(env.gen.legal(12, 0, "gauss"));
    jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(3, 4, 1), 1, "gauss"));
    burst(jobs, start);
    cycles = jobs[4].record_b_cycle - start;
    $display(
        "perf throughput: %0d cycles for four 4,096-point FFTs and one 3,240-point IDFT, budget %0d, %0d %s",
        cycles, ThroughputBudget,
        (cycles > ThroughputBudget) ? cycles - ThroughputBudget : ThroughputBudget - cycles,
        (cycles > ThroughputBudget) ? "over" : "to spare");
    if (cycles > ThroughputBudget)
      ppl_tb_log::error($sformatf(
                        "throughput: %0d cycles, %0d over the budget of %0d",
                        cycles,
                        cycles - ThroughputBudget,
                        ThroughputBudget
                        ));
    timeline("throughput", jobs, start);
    stage_table("throughput", jobs, 0, start, jobs[4].record_b_cycle);
    throughput_breakdown(jobs, start);

    // small jobs
    jobs.delete();
    for (int unsigned k = 0; k < StreamJobs; k++)
      jobs.push_back(env.gen.legal_size(ppl_tb_sizes::make(2, 1), 1, "gauss"));
    stream(jobs, start);
    rate("small_jobs", jobs, start, 1);

    // mixed sizes and directions, for information
    jobs.delete();
    for (int unsigned k = 0; k < StreamJobs; k++) jobs.push_back(env.gen.banded(BandSmall));
    stream(jobs, start);
    rate("mix", jobs, start, 0);

    expect_success(all_jobs);
    $display("perf: peak outstanding reads %0d, writes %0d", env.mem.max_reads_seen,
             env.mem.max_writes_seen);
  endtask

  // every job posted before one DRING_PROD write
  task burst(ppl_tb_job jobs[$], output longint unsigned start);
    ppl_tb_job none[$];
    foreach (jobs[k]) begin
      env.sw.post(jobs[k]);
      all_jobs.push_back(jobs[k]);
    end
    env.sw.kick();
    start = env.sw.kick_cycle;
    env.sw.run_jobs(none);
    settle(jobs);
  endtask

  // ring topped up to Queued jobs past the last record response
  task stream(ppl_tb_job jobs[$], output longint unsigned start);
    int unsigned next = 0;
    int unsigned acked_base = env.sb.records_acked;
    start = 0;
    while (next < jobs.size() || env.sw.pending() != 0) begin
      int unsigned handled;
      int unsigned added = 0;
      while (next < jobs.size() && next - (env.sb.records_acked - acked_base) < Queued) begin
        env.sw.post(jobs[next]);
        all_jobs.push_back(jobs[next]);
        next++;
        added++;
      end
      if (added > 0) begin
        env.sw.kick();
        if (start == 0) start = env.sw.kick_cycle;
      end
      env.sw.service(handled);
      if (handled == 0) env.cycles(1);
    end
    settle(jobs);
  endtask

  // every record response, then IDLE, so that the next phase starts empty
  task settle(ppl_tb_job jobs[$]);
    foreach (jobs[k]) begin
      for (int unsigned waited = 0; jobs[k].record_b_cycle == 0; waited++) begin
        if (waited > env.sw.wait_limit) begin
          ppl_tb_log::error($sformatf("%s: no record response", jobs[k].describe()));
          return;
        end
        env.cycles(1);
      end
    end
    env.sw.wait_idle();
  endtask

  task rate(string name, ppl_tb_job jobs[$], longint unsigned start, bit checked);
    longint unsigned first = jobs[Queued-1].record_b_cycle;
    longint unsigned last = jobs[jobs.size()-1].record_b_cycle;
    int unsigned intervals = jobs.size() - Queued;
    longint unsigned shortest = '1;
    longint unsigned longest = 0;
    real mean = real'(last - first) / real'(intervals);
    for (int unsigned k = Queued; k < jobs.size(); k++) begin
      longint unsigned gap = jobs[k].record_b_cycle - jobs[k-1].record_b_cycle;
      if (gap < shortest) shortest = gap;
      if (gap > longest) longest = gap;
    end
    if (checked) begin
      $display(
          "perf %s: %0.1f cycles between records over %0d intervals (%0d to %0d), budget %0d, %0.1f %s",
          name, mean, intervals, shortest, longest, SmallJobBudget,
          (mean > real'(SmallJobBudget)) ? mean - real'(SmallJobBudget) : real'(SmallJobBudget) - mean,
          (mean > real'(SmallJobBudget)) ? "over" : "to spare");
      if (last - first > longint'(SmallJobBudget) * intervals)
        ppl_tb_log::error(
            $sformatf("%s: %0.1f cycles between records, budget %0d", name, mean, SmallJobBudget));
    end else begin
      $display("perf %s: %0.1f cycles between records over %0d intervals (%0d to %0d), no budget",
               name, mean, intervals, shortest, longest);
    end
    window_limit(name, jobs);
    timeline(name, jobs, start);
    stage_table(name, jobs, Queued, first, last);
  endtask

  // with a fixed number of jobs in flight the interval is at least their mean stay over that number
  function void window_limit(string name, ppl_tb_job jobs[$]);
    longint total = 0;
    int unsigned count = 0;
    real stay;
    for (int unsigned k = Queued; k < jobs.size(); k++) begin
      if (!ppl_perf_timeline::seen(jobs[k].index, PerfFetchRequest)) continue;
      total += longint'(jobs[k].record_b_cycle) - cycle_of(jobs[k], PerfFetchRequest);
      count++;
    end
    if (count == 0) return;
    stay = real'(total) / real'(count);
    $display(
        "perf %s window: %0.1f cycles from descriptor fetch to record response, %0.1f per job with %0d queued",
        name, stay, stay / real'(Queued), Queued);
  endfunction

  function string stamp(ppl_tb_job job, ppl_perf_event_e kind, longint unsigned origin);
    if (!ppl_perf_timeline::seen(job.index, kind)) return "-";
    return $sformatf("%0d", cycle_of(job, kind) - longint'(origin));
  endfunction

  // cycles after the doorbell write
  function void timeline(string name, ppl_tb_job jobs[$], longint unsigned origin);
    ppl_perf_event_e marks[$];
    string row;

    marks = '{
        PerfFetchData,
        PerfClaim,
        PerfLoadFirstBeat,
        PerfLoadLastBeat,
        PerfLoaded,
        PerfComputeStart,
        PerfReadStart,
        PerfReadEnd,
        PerfComputed,
        PerfDrainStart,
        PerfDrainFirstBeat,
        PerfDrainLastBeat,
        PerfDrainDone
    };
    $display("%s timeline, cycles after the first DRING_PROD write at %0d", name, origin);
    $display("  %5s %5s %3s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s %6s", "index",
             "size", "dir", "fetch", "claim", "ld_rd", "ld_end", "loaded", "cp_in", "rd_1st",
             "rd_end", "cp_out", "dr_in", "dr_1st", "dr_end", "dr_b", "rec_b");
    foreach (jobs[k]) begin
      row = $sformatf("  %5d %5d %3s", jobs[k].index, jobs[k].full_size(),
                      jobs[k].inverse() ? "inv" : "fwd");
      foreach (marks[m]) row = {row, $sformatf(" %6s", stamp(jobs[k], marks[m], origin))};
      row = {row, $sformatf(" %6d", longint'(jobs[k].record_b_cycle) - longint'(origin))};
      $display("%s", row);
    end
  endfunction

  function longint span(ppl_tb_job job, ppl_perf_event_e from, ppl_perf_event_e to);
    if (!ppl_perf_timeline::seen(job.index, from) || !ppl_perf_timeline::seen(job.index, to))
      return -1;
    return cycle_of(job, to) - cycle_of(job, from);
  endfunction

  // per stage: mean and worst time per job, cycles with any job in the stage, jobs held on
  // average, and for a stage with a fixed number of places the share of them in use
  function void stage_table(string name, ppl_tb_job jobs[$], int unsigned first_job,
                            longint unsigned low, longint unsigned high);
    longint unsigned window = (high > low) ? high - low : 1;
    real best_use = -1.0;
    string bottleneck = "none";
    real bottleneck_mean;
    int unsigned bottleneck_places = 1;
    bit covered[];

    $display("%s stages over cycles %0d to %0d", name, low, high);
    $display("  %-15s %8s %6s %6s %6s %6s", "stage", "mean", "worst", "busy%", "held", "use%");
    for (int s = 0; s < StageCount; s++) begin
      longint total = 0;
      longint worst = 0;
      int unsigned count = 0;
      longint clipped = 0;
      longint busy = 0;
      real mean;
      real held;
      covered = new[window];
      for (int unsigned k = 0; k < jobs.size(); k++) begin
        longint length = span(jobs[k], stage_from[s], stage_to[s]);
        longint begin_cycle;
        longint end_cycle;
        if (length < 0) continue;
        if (k >= first_job) begin
          total += length;
          count++;
          if (length > worst) worst = length;
        end
        begin_cycle = cycle_of(jobs[k], stage_from[s]);
        end_cycle   = begin_cycle + length;
        if (begin_cycle < longint'(low)) begin_cycle = longint'(low);
        if (end_cycle > longint'(high)) end_cycle = longint'(high);
        for (longint c = begin_cycle; c < end_cycle; c++) begin
          int position = int'(c - longint'(low));
          clipped++;
          covered[position] = 1'b1;
        end
      end
      foreach (covered[c]) if (covered[c]) busy++;
      mean = (count > 0) ? real'(total) / real'(count) : 0.0;
      held = real'(clipped) / real'(window);
      if (stage_capacity[s] > 0) begin
        real use_share = held / real'(stage_capacity[s]);
        $display("  %-15s %8.1f %6d %6.1f %6.2f %6.1f", stage_name[s], mean, worst,
                 100.0 * real'(busy) / real'(window), held, 100.0 * use_share);
        if (use_share > best_use) begin
          best_use = use_share;
          bottleneck = stage_name[s];
          bottleneck_mean = mean;
          bottleneck_places = stage_capacity[s];
        end
      end else begin
        $display("  %-15s %8.1f %6d %6.1f %6.2f %6s", stage_name[s], mean, worst,
                 100.0 * real'(busy) / real'(window), held, "-");
      end
    end
    $display(
        "perf %s busiest: %s, %0.1f%% in use, %0.1f cycles per job over %0d at a time, %0.1f per job",
        name, bottleneck, 100.0 * best_use, bottleneck_mean, bottleneck_places,
        bottleneck_mean / real'(bottleneck_places));
    per_job_summary(name, jobs, first_job);
  endfunction

  function real mean_span(ppl_tb_job jobs[$], int unsigned first_job, ppl_perf_event_e from,
                          ppl_perf_event_e to);
    longint total = 0;
    int unsigned count = 0;
    for (int unsigned k = first_job; k < jobs.size(); k++) begin
      longint length = span(jobs[k], from, to);
      if (length < 0) continue;
      total += length;
      count++;
    end
    return (count > 0) ? real'(total) / real'(count) : 0.0;
  endfunction

  // mean cycles from each mark to the next, one name per step
  function string steps(ppl_tb_job jobs[$], int unsigned first_job, string names[$],
                        ppl_perf_event_e marks[$]);
    string line = "";
    foreach (names[k]) begin
      if (k > 0) line = {line, ", "};
      line = {
        line, $sformatf("%s %0.1f", names[k], mean_span(jobs, first_job, marks[k], marks[k+1]))
      };
    end
    return line;
  endfunction

  function void per_job_summary(string name, ppl_tb_job jobs[$], int unsigned first_job);
    string names[$];
    ppl_perf_event_e marks[$];

    names = '{
        "fetch",
        "to load",
        "load",
        "to compute",
        "compute",
        "to drain",
        "drain",
        "drain response",
        "completion"
    };
    marks = '{
        PerfFetchRequest,
        PerfFetchData,
        PerfLoadAccept,
        PerfLoaded,
        PerfComputeStart,
        PerfComputed,
        PerfDrainStart,
        PerfDrainLastBeat,
        PerfDrainDone,
        PerfRecordDone
    };
    $display("perf %s per job: %s", name, steps(jobs, first_job, names, marks));

    names = '{"to claim", "to read request", "to first beat", "beats", "to loaded"};
    marks = '{
        PerfLoadAccept,
        PerfClaim,
        PerfLoadRequest,
        PerfLoadFirstBeat,
        PerfLoadLastBeat,
        PerfLoaded
    };
    $display("  load: %s", steps(jobs, first_job, names, marks));

    names = '{"to write request", "to first beat", "beats"};
    marks = '{PerfDrainStart, PerfDrainRequest, PerfDrainFirstBeat, PerfDrainLastBeat};
    $display("  drain: %s", steps(jobs, first_job, names, marks));

    names = '{"to record request", "to record beat", "to response"};
    marks = '{PerfDrainDone, PerfRecordRequest, PerfRecordBeat, PerfRecordDone};
    $display("  completion: %s", steps(jobs, first_job, names, marks));
  endfunction

  // the figure as head, compute read side, gaps between jobs in compute and tail
  function void throughput_breakdown(ppl_tb_job jobs[$], longint unsigned start);
    ppl_tb_job head_job = jobs[0];
    ppl_tb_job tail_job = jobs[jobs.size()-1];
    longint origin = longint'(start);
    longint finish = longint'(tail_job.record_b_cycle);
    longint reads = 0;
    longint gaps = 0;
    longint head;
    longint tail;

    foreach (jobs[k]) begin
      longint length = span(jobs[k], PerfReadStart, PerfReadEnd);
      if (length < 0) begin
        $display("perf throughput breakdown: no compute stamps for %s", jobs[k].describe());
        return;
      end
      reads += length;
      if (k > 0) gaps += cycle_of(jobs[k], PerfReadStart) - cycle_of(jobs[k-1], PerfReadEnd);
    end
    head = cycle_of(head_job, PerfReadStart) - origin;
    tail = finish - cycle_of(tail_job, PerfReadEnd);

    $display("perf throughput breakdown: head %0d + compute reads %0d + gaps %0d + tail %0d", head,
             reads, gaps, tail);
    $display("perf throughput head: fetch %0d, to load %0d, load %0d, to first read %0d", cycle_of(
             head_job, PerfFetchData) - origin, span(head_job, PerfFetchData, PerfLoadAccept), span(
             head_job, PerfLoadAccept, PerfLoaded), span(head_job, PerfLoaded, PerfReadStart));
    $display(
        "perf throughput tail: compute pipeline %0d, to drain %0d, drain %0d, response %0d, completion %0d",
        span(tail_job, PerfReadEnd, PerfComputed), span(tail_job, PerfComputed, PerfDrainStart),
        span(tail_job, PerfDrainStart, PerfDrainLastBeat), span(
        tail_job, PerfDrainLastBeat, PerfDrainDone), finish - cycle_of(tail_job, PerfDrainDone));
  endfunction

  function longint cycle_of(ppl_tb_job job, ppl_perf_event_e kind);
    return longint'(ppl_perf_timeline::at(job.index, kind));
  endfunction
endclass
