typedef enum bit [1:0] {
  OverlayApart,
  OverlayOwnInput,
  OverlayEarlierInput,
  OverlayEarlierOutput
} ppl_overlay_e;

// A job whose output can land on its own input or inside a region of an earlier job. The
// region is the target, and the output starts at the beat that holds target sample
// target_sample, so the two share at least one word.
class ppl_overlay_item extends ppl_tb_job_item;
  rand ppl_overlay_e overlay;
  rand bit [1:0] src_class;
  rand bit [1:0] dst_class;
  rand bit [11:0] target_sample;
  longint unsigned target_addr;
  int unsigned target_stride = 1;
  int unsigned target_points = 1;

  constraint c_apart {overlay == OverlayApart;}

  constraint c_stride_classes {
    src_class != 3;
    dst_class != 3;
    (src_stride == 1) == (src_class == 0);
    (src_stride inside {[2 : 4]}) == (src_class == 1);
    (dst_stride == 1) == (dst_class == 0);
    (dst_stride inside {[2 : 4]}) == (dst_class == 1);
  }

  constraint c_overlay {
    overlay == OverlayOwnInput -> dst_stride == src_stride;
    overlay >= OverlayEarlierInput -> target_sample < target_points;
    overlay >= OverlayEarlierInput -> dst_stride == 1 || target_stride == 1;
    overlay >= OverlayEarlierInput -> dst_stride <= 64;
  }

  function void post_randomize();
    super.post_randomize();
    if (!build) return;
    if (overlay == OverlayOwnInput) desc.dst_addr = desc.src_addr;
    if (overlay >= OverlayEarlierInput)
      desc.dst_addr = (target_addr + 4 * longint'(target_sample) * target_stride) & ~longint'(15);
  endfunction
endclass

// what the bus showed of one job
class ppl_overlay_entry;
  ppl_tb_job job;
  longint unsigned burst_addr[$];
  int unsigned burst_len[$];
  int unsigned next_burst;
  int unsigned read_issued;
  int unsigned read_beats;
  longint unsigned last_read_cycle;
  int unsigned sample_of[longint unsigned];
  bit [31:0] written[longint unsigned];
  int unsigned write_count[longint unsigned];
  longint unsigned write_cycle[longint unsigned];
  ppl_overlay_entry earlier_overlaps[$];

  function bit done_writing();
    return next_burst == burst_addr.size();
  endfunction
endclass

// Follows the AXI4 ports and gives every load burst and output burst to a job by its
// address. An output burst goes to the first job whose next burst it is, which is the
// earlier job where two outputs start at the same address.
class ppl_overlay_monitor;
  virtual ppl_tb_if vif;
  ppl_tb_sw sw;
  longint unsigned seed;
  ppl_overlay_entry entries[$];

  int reads_owner[$];
  int unsigned reads_left[$];
  int writes_owner[$];
  longint unsigned writes_addr[$];
  int unsigned writes_len[$];
  ppl_tb_burst w_current;
  ppl_tb_burst w_done[$];
  bit aw_waiting;
  longint unsigned aw_presented;

  int unsigned first_writes_checked;
  longint unsigned closest_margin = 64'hFFFF_FFFF_FFFF_FFFF;
  int unsigned overlap_bursts_checked;
  int unsigned samples_checked;

  function new(virtual ppl_tb_if vif, ppl_tb_sw sw, longint unsigned seed);
    this.vif  = vif;
    this.sw   = sw;
    this.seed = seed;
    w_current = new();
  endfunction

  task run();
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        reads_owner.delete();
        reads_left.delete();
        writes_owner.delete();
        writes_addr.delete();
        writes_len.delete();
        w_done.delete();
        w_current  = new();
        aw_waiting = 0;
      end else begin
        sample (vif.cycle, vif.axi_req, vif.axi_rsp);
      end
    end
  endtask

  function void clear();
    entries.delete();
  endfunction

  // expected output bursts, and earlier jobs that share an output word
  function void track(ppl_tb_job job);
    ppl_overlay_entry entry = new();
    entry.job = job;
    if (job.desc.dst_stride >= 5) begin
      for (int unsigned k = 0; k < job.span_size(); k++) begin
        entry.burst_addr.push_back(job.dst_sample_addr(k) & ~longint'(15));
        entry.burst_len.push_back(0);
      end
    end else begin
      for (longint unsigned addr = job.dst_low(); addr < job.dst_end();) begin
        longint unsigned boundary = ((addr >> 8) + 1) << 8;
        longint unsigned last = (boundary < job.dst_end()) ? boundary : job.dst_end();
        entry.burst_addr.push_back(addr);
        entry.burst_len.push_back(int'((last - addr) / 16) - 1);
        addr = last;
      end
    end
    for (int unsigned k = 0; k < job.span_size(); k++) entry.sample_of[job.dst_sample_addr(k)] = k;

    foreach (entries[e]) begin
      foreach (entries[e].sample_of[word]) begin
        if (entry.sample_of.exists(word)) begin
          entry.earlier_overlaps.push_back(entries[e]);
          break;
        end
      end
    end
    entries.push_back(entry);
  endfunction

  function void sample (longint unsigned cycle, axi_req_t req, axi_rsp_t rsp);
    if (req.aw_valid && !aw_waiting) aw_presented = cycle;
    aw_waiting = req.aw_valid && !rsp.aw_ready;

    if (req.ar_valid && rsp.ar_ready) take_ar(req.ar.addr, req.ar.len);
    if (rsp.r_valid && req.r_ready) take_r(cycle);
    if (req.aw_valid && rsp.aw_ready) take_aw(req.aw.addr, req.aw.len, cycle);
    if (req.w_valid && rsp.w_ready) take_w(req.w, cycle);

    while (writes_owner.size() > 0 && w_done.size() > 0)
    apply(writes_owner.pop_front(), writes_addr.pop_front(), writes_len.pop_front(),
          w_done.pop_front());
  endfunction

  function void take_ar(longint unsigned addr, int unsigned len);
    int owner = -1;
    if (!sw.in_dring(addr)) begin
      foreach (entries[e]) begin
        ppl_tb_job job = entries[e].job;
        if (entries[e].read_issued < job.in_beats() && addr >= job.src_low() &&
            addr < job.src_end()) begin
          owner = e;
          break;
        end
      end
      if (owner < 0)
        ppl_tb_log::error($sformatf("read burst at 0x%010h len %0d loads no tracked job", addr, len
                          ));
      else entries[owner].read_issued += len + 1;
    end
    reads_owner.push_back(owner);
    reads_left.push_back(len + 1);
  endfunction

  function void take_r(longint unsigned cycle);
    if (reads_owner.size() == 0) begin
      ppl_tb_log::error("R beat with no read burst outstanding");
      return;
    end
    if (reads_owner[0] >= 0) begin
      entries[reads_owner[0]].read_beats++;
      entries[reads_owner[0]].last_read_cycle = cycle;
    end
    reads_left[0]--;
    if (reads_left[0] == 0) begin
      void'(reads_owner.pop_front());
      void'(reads_left.pop_front());
    end
  endfunction

  function void take_aw(longint unsigned addr, int unsigned len, longint unsigned cycle);
    int owner = -1;
    if (!sw.in_cring(addr)) begin
      foreach (entries[e]) begin
        ppl_overlay_entry entry = entries[e];
        if (!entry.done_writing() && entry.burst_addr[entry.next_burst] == addr &&
            entry.burst_len[entry.next_burst] == len) begin
          owner = e;
          break;
        end
      end
      if (owner < 0) begin
        ppl_tb_log::error(
            $sformatf("write burst at 0x%010h len %0d is the next output burst of no job", addr, len
            ));
        owner = -2;
      end else begin
        ppl_overlay_entry entry = entries[owner];
        if (entry.next_burst == 0) check_first_write(owner);
        foreach (entry.earlier_overlaps[o]) begin
          if (!entry.earlier_overlaps[o].done_writing())
            ppl_tb_log::error($sformatf(
                              "%s: output burst at 0x%010h taken in cycle %0d ahead of burst %0d of %0d of %s, whose output it overlaps",
                              entry.job.describe(),
                              addr,
                              cycle,
                              entry.earlier_overlaps[o].next_burst,
                              entry.earlier_overlaps[o].burst_addr.size(),
                              entry.earlier_overlaps[o].job.describe()
                              ));
        end
        if (entry.earlier_overlaps.size() > 0) overlap_bursts_checked++;
        entry.next_burst++;
      end
    end
    writes_owner.push_back(owner);
    writes_addr.push_back(addr);
    writes_len.push_back(len);
  endfunction

  // every load up to this job's own must be complete before its first output AW appears
  function void check_first_write(int owner);
    ppl_overlay_entry writer = entries[owner];
    first_writes_checked++;
    for (int e = 0; e <= owner; e++) begin
      ppl_overlay_entry loader = entries[e];
      if (aw_presented > loader.last_read_cycle &&
          aw_presented - loader.last_read_cycle < closest_margin)
        closest_margin = aw_presented - loader.last_read_cycle;
      if (loader.read_beats != loader.job.in_beats() || loader.last_read_cycle >= aw_presented) begin
        ppl_tb_log::error($sformatf(
                          "%s: first output AW presented in cycle %0d with %0d of %0d R beats of the load of %s taken, the last in cycle %0d",
                          writer.job.describe(),
                          aw_presented,
                          loader.read_beats,
                          loader.job.in_beats(),
                          loader.job.describe(),
                          loader.last_read_cycle
                          ));
        return;
      end
    end
  endfunction

  function void take_w(axi_w_t w, longint unsigned cycle);
    w_current.data.push_back(w.data);
    w_current.strb.push_back(w.strb);
    if (!w.last) return;
    w_current.due = cycle;
    w_done.push_back(w_current);
    w_current = new();
  endfunction

  function void apply(int owner, longint unsigned addr, int unsigned len, ppl_tb_burst burst);
    ppl_overlay_entry entry;
    if (burst.data.size() != len + 1)
      ppl_tb_log::error(
          $sformatf(
          "W burst of %0d beats for the AW at 0x%010h len %0d", burst.data.size(), addr, len));
    if (owner < 0) return;
    entry = entries[owner];
    foreach (burst.data[beat]) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        longint unsigned word = addr + 16 * longint'(beat) + 4 * lane;
        logic [3:0] mask = burst.strb[beat][4*lane+:4];
        if (mask == 0) continue;
        if (mask != 4'hF || !entry.sample_of.exists(word)) begin
          ppl_tb_log::error($sformatf(
                            "%s: strobes %b on 0x%010h, which holds no output sample of the job",
                            entry.job.describe(),
                            mask,
                            word
                            ));
          continue;
        end
        entry.written[word] = burst.data[beat][32*lane+:32];
        entry.write_count[word] = entry.write_count.exists(word) ? entry.write_count[word] + 1 : 1;
        entry.write_cycle[word] = burst.due;
      end
    end
  endfunction

  // every sample once, bit for bit as the reference model gave it
  function void check_written(ppl_overlay_entry entry);
    ppl_tb_job job = entry.job;
    if (!entry.done_writing())
      ppl_tb_log::error($sformatf(
                        "%s: %0d of %0d output bursts seen",
                        job.describe(),
                        entry.next_burst,
                        entry.burst_addr.size()
                        ));
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      longint unsigned word = job.dst_sample_addr(k);
      ppl_sample_t seen;
      ppl_sample_t want = job.expected[k];
      if (!entry.write_count.exists(word) || entry.write_count[word] != 1) begin
        ppl_tb_log::error($sformatf(
                          "%s: output sample %0d written %0d times",
                          job.describe(),
                          k,
                          entry.write_count.exists(
                              word
                          ) ? entry.write_count[word] : 0
                          ));
        return;
      end
      seen = entry.written[word];
      if (seen != want) begin
        ppl_tb_log::error($sformatf(
                          "%s: mismatch: size %0d %s mode %0d strides %0d/%0d seed %0d sample %0d expected (%0d, %0d) seen (%0d, %0d), W in cycle %0d",
                          job.describe(),
                          job.full_size(),
                          job.desc.inverse ? "inverse" : "forward",
                          int'(job.desc.mode),
                          job.desc.src_stride,
                          job.desc.dst_stride,
                          seed,
                          k,
                          int'(want.i),
                          int'(want.q),
                          int'(seen.i),
                          int'(seen.q),
                          entry.write_cycle[word]
                          ));
        return;
      end
      samples_checked++;
    end
  endfunction
endclass

// the whole record that a successful job leaves in its slot
function automatic bit [127:0] ppl_tb_record_of(ppl_tb_job job, int unsigned number,
                                                int unsigned cring_log2);
  ppl_cpl_t record = '0;
  record.phase = !number[cring_log2];
  record.error = ErrNone;
  record.tag = job.desc.tag;
  record.exponent = job.exponent;
  record.desc_index = job.index;
  record.peak = job.peak;
  record.sat_count = job.sat_count;
  return record;
endfunction

class ppl_test_in_place extends ppl_tb_test;
  // a target's blocks leave room for an overlaying output of up to 4,096 samples at stride 64
  localparam longint unsigned TargetRoom = 4 * 4096 * 64 * 2;

  ppl_overlay_item item;
  ppl_overlay_monitor monitor;

  function new(ppl_tb_env env);
    super.new("in_place", env);
  endfunction

  function void start_draw(longint unsigned room = 0);
    env.gen.start("gauss", room);
    item.c_size_weight.constraint_mode(0);
    item.vary_strides();
  endfunction

  function ppl_tb_job finish_overlay();
    ppl_tb_job job = new();
    job.desc = item.desc;
    job.stimulus = item.stimulus;
    env.gen.write_input(job, item.payload);
    prepare_over(job);
    return job;
  endfunction

  function ppl_tb_job own_input(bit precoding_size, bit inverse_job, bit strided);
    start_draw();
    item.c_apart.constraint_mode(0);
    if (!item.randomize() with {
          overlay == OverlayOwnInput;
          (p3 != 0) == precoding_size;
          inverse == inverse_job;
          (src_class != 0) == strided;
        })
      env.gen.draw_failed("job in place");
    return finish_overlay();
  endfunction

  // an earlier job whose input or output a later one overwrites
  function ppl_tb_job target(int unsigned stride_limit);
    start_draw(TargetRoom);
    if (!item.randomize() with {
          band != BandSmall;
          src_stride <= stride_limit;
          dst_stride <= stride_limit;
        })
      env.gen.draw_failed("target job");
    return env.gen.finish();
  endfunction

  function ppl_tb_job over(ppl_tb_job earlier, ppl_overlay_e where, bit small_later,
                           int unsigned stride_limit);
    bit on_output = where == OverlayEarlierOutput;
    start_draw();
    item.c_apart.constraint_mode(0);
    item.target_addr   = on_output ? earlier.dst_low() : earlier.src_low();
    item.target_stride = on_output ? earlier.desc.dst_stride : earlier.desc.src_stride;
    item.target_points = earlier.span_size();
    if (!item.randomize() with {
          overlay == where;
          small_later -> band == BandSmall;
          dst_stride <= stride_limit;
        })
      env.gen.draw_failed("overlaying job");
    return finish_overlay();
  endfunction

  function int unsigned shared_words(ppl_tb_job later, ppl_tb_job earlier, bit on_output);
    int unsigned count = 0;
    for (int unsigned k = 0; k < earlier.span_size(); k++) begin
      longint unsigned word = on_output ? earlier.dst_sample_addr(k) : earlier.src_sample_addr(k);
      if (word >= later.dst_low() && word < later.dst_high() &&
          (word - later.dst_low()) % (4 * longint'(later.desc.dst_stride)) == 0)
        count++;
    end
    return count;
  endfunction

  // no fill over the input, and the words around the samples keep their contents as guards
  function void prepare_over(ppl_tb_job job);
    longint unsigned top = longint'(1) << AddrWidth;
    longint unsigned candidates[$];
    bit is_sample[longint unsigned];
    job.guards.delete();
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      longint unsigned addr = job.dst_sample_addr(k);
      is_sample[addr] = 1;
      env.mem.forget_offers(addr, 1);
      if (job.desc.dst_stride == 1) continue;
      for (int w = 0; w < 4; w++) candidates.push_back((addr & ~longint'(15)) + 4 * w);
      candidates.push_back(addr + 4);
    end
    candidates.push_back(job.dst_low() - 4);
    if (job.dst_high() < top) candidates.push_back(job.dst_high());
    foreach (candidates[c]) begin
      longint unsigned addr = candidates[c];
      if (is_sample.exists(addr) || job.guards.exists(addr)) continue;
      job.guards[addr] = env.mem.read_word(addr);
      env.mem.write_word(addr, job.guards[addr]);
      env.mem.forget_offers(addr, 1);
    end
  endfunction

  // Expected values come from the input as it stands before the doorbell, because the
  // outputs of these jobs overwrite inputs.
  task run_with_scoreboard(ppl_tb_job jobs[$]);
    ppl_tb_job none[$];
    env.setup_rings(5, 5);
    env.sw.enable();
    monitor.clear();
    foreach (jobs[k]) begin
      env.sw.post(jobs[k]);
      env.sb.prediction(jobs[k]);
      monitor.track(jobs[k]);
    end
    env.sw.kick();
    env.sw.run_jobs(none);
    expect_success(jobs);
    foreach (monitor.entries[e]) monitor.check_written(monitor.entries[e]);
  endtask

  // Overlapping outputs go through the scoreboard, which gives each burst to its job by
  // the order of the jobs on AW. The monitor and the final memory are checked on top.
  task run_overlapping(ppl_tb_job jobs[$]);
    bit [31:0] final_words[longint unsigned];
    string owner[longint unsigned];
    ppl_tb_job none[$];
    int unsigned ordered_before = env.sb.ordered_writes;

    env.setup_rings(4, 4);
    env.sw.enable();
    monitor.clear();

    // every word of a beat that holds a sample, and the words either side
    foreach (jobs[j]) begin
      ppl_tb_job job = jobs[j];
      for (int unsigned k = 0; k < job.span_size(); k++) begin
        longint unsigned beat = job.dst_sample_addr(k) & ~longint'(15);
        for (int w = 0; w < 4; w++) final_words[beat+4*w] = env.mem.read_word(beat + 4 * w);
      end
      final_words[job.dst_low()-4] = env.mem.read_word(job.dst_low() - 4);
      final_words[job.dst_high()]  = env.mem.read_word(job.dst_high());
    end

    foreach (jobs[j]) begin
      env.sw.post(jobs[j]);
      env.sb.prediction(jobs[j]);
      monitor.track(jobs[j]);
    end
    env.sw.kick();
    env.sw.run_jobs(none);
    expect_success(jobs);
    fail_if(env.sb.ordered_writes == ordered_before,
            "the scoreboard gave no output burst to a job whose output overlaps an earlier one");

    foreach (monitor.entries[e]) monitor.check_written(monitor.entries[e]);

    // later jobs' samples land over earlier ones, every other word keeps its contents
    foreach (jobs[j]) begin
      for (int unsigned k = 0; k < jobs[j].span_size(); k++) begin
        final_words[jobs[j].dst_sample_addr(k)] = jobs[j].expected[k];
        owner[jobs[j].dst_sample_addr(k)] = $sformatf("sample %0d of %s", k, jobs[j].describe());
      end
    end
    foreach (final_words[addr]) begin
      if (env.mem.read_word(addr) != final_words[addr]) begin
        ppl_tb_log::error($sformatf(
                          "memory at 0x%010h holds 0x%08h after the jobs, expected 0x%08h (%s)",
                          addr,
                          env.mem.read_word(
                              addr
                          ),
                          final_words[addr],
                          owner.exists(
                              addr
                          ) ? owner[addr] : "unchanged"
                          ));
        break;
      end
    end
  endtask

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job targets[$];
    int unsigned shared;

    item = new();
    item.alloc = env.alloc;
    item.srandom(int'(env.rng.next()));
    env.gen.item = item;
    monitor = new(env.vif, env.sw, env.seed);
    fork
      monitor.run();
    join_none

    // in place, over both size classes, both directions and both stride kinds
    for (int unsigned corner = 0; corner < 8; corner++)
      jobs.push_back(own_input(corner[0], corner[1], corner[2]));
    for (int unsigned k = 0; k < 2; k++)
      jobs.push_back(own_input(env.rng.chance(50), env.rng.chance(50), env.rng.chance(50)));
    env.gen.shuffle(jobs);
    run_with_scoreboard(jobs);

    // outputs over the input of a job still queued ahead, on a busy bus
    env.mem.set_random(env.rng);
    jobs.delete();
    for (int unsigned round = 0; round < 4; round++) begin
      ppl_tb_job   earlier;
      ppl_tb_job   later;
      int unsigned pick;
      targets.push_back(target(64));
      jobs.push_back(targets[targets.size()-1]);
      if (env.rng.chance(50)) jobs.push_back(own_input(env.rng.chance(50), env.rng.chance(50), 0));

      // each target is overwritten once, so no two outputs overlap here
      pick = env.rng.range(0, targets.size() - 1);
      earlier = targets[pick];
      targets.delete(pick);
      later  = over(earlier, OverlayEarlierInput, env.rng.chance(75), 64);
      shared = shared_words(later, earlier, 0);
      fail_if(shared == 0, $sformatf(
              "%s shares no word with the input of %s", later.describe(), earlier.describe()));
      jobs.push_back(later);
    end
    run_with_scoreboard(jobs);

    // two outputs over one another, the later job small or not
    env.mem.set_random(env.rng);
    jobs.delete();
    for (int unsigned round = 0; round < 3; round++) begin
      ppl_tb_job earlier = target(16);
      ppl_tb_job later = over(earlier, OverlayEarlierOutput, round != 2, 16);
      shared = shared_words(later, earlier, 1);
      fail_if(shared == 0, $sformatf(
              "%s shares no word with the output of %s", later.describe(), earlier.describe()));
      jobs.push_back(earlier);
      jobs.push_back(later);
    end
    run_overlapping(jobs);

    fail_if(monitor.overlap_bursts_checked == 0, "no output burst over an earlier output was seen");
    $display(
        "in_place: %0d first output AWs checked against the loads, the closest %0d cycles after the last R beat, %0d bursts over an earlier output, %0d samples checked on W",
        monitor.first_writes_checked, monitor.closest_margin, monitor.overlap_bursts_checked,
        monitor.samples_checked);
    $display(
        "in_place: scoreboard gave %0d bursts to jobs over an earlier output, %0d bursts claimed by two jobs",
        env.sb.ordered_writes, env.sb.contested_writes);
  endtask
endclass
