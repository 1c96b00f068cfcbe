// One way to give the load bursts seen so far to jobs, keyed by job serial. The order of
// different jobs' loads on AR is free, so a burst that several jobs could take next keeps
// one reading per choice until later bursts, output AWs or records rule the others out.
class ppl_tb_reading;
  int unsigned taken[int unsigned];
  int unsigned issued[int unsigned];
  int unsigned beats[int unsigned];
  longint unsigned first_presented[int unsigned];
  longint unsigned last_beat[int unsigned];
  longint unsigned failed_at[int unsigned];
  int owners[$];

  function ppl_tb_reading copy();
    ppl_tb_reading clone = new();
    clone.taken = taken;
    clone.issued = issued;
    clone.beats = beats;
    clone.first_presented = first_presented;
    clone.last_beat = last_beat;
    clone.failed_at = failed_at;
    clone.owners = owners;
    return clone;
  endfunction

  function int unsigned taken_by(int unsigned serial);
    return taken.exists(serial) ? taken[serial] : 0;
  endfunction

  function int unsigned beats_of(int unsigned serial);
    return beats.exists(serial) ? beats[serial] : 0;
  endfunction

  function void take(int unsigned serial, int unsigned len, longint unsigned presented);
    if (!taken.exists(serial)) begin
      taken[serial] = 0;
      issued[serial] = 0;
      first_presented[serial] = presented;
    end
    taken[serial]++;
    issued[serial] += len + 1;
    owners.push_back(serial);
  endfunction

  function void forget(int unsigned serial);
    taken.delete(serial);
    issued.delete(serial);
    beats.delete(serial);
    first_presented.delete(serial);
    last_beat.delete(serial);
    failed_at.delete(serial);
  endfunction

  function string key();
    string text = "";
    foreach (owners[k]) text = {text, $sformatf("%0d,", owners[k])};
    foreach (taken[serial])
    text = {
      text,
      $sformatf(
          ";%0d:%0d:%0d:%0d:%0d",
          serial,
          taken[serial],
          beats_of(
              serial
          ),
          last_beat.exists(
              serial
          ) ? last_beat[serial] : 0,
          failed_at.exists(
              serial
          ) ? failed_at[serial] + 1 : 0
      )
    };
    return text;
  endfunction
endclass

// One way to give the output AWs whose data has not arrived yet to jobs. Outputs that share
// no word can have the same next burst, so such an AW keeps one reading per job until the
// strobes of its data or a later AW rule the others out.
class ppl_tb_write_reading;
  int owners[$];
  longint unsigned next_write[int unsigned];
  int unsigned next_sample[int unsigned];
  int unsigned aw_beats[int unsigned];

  function ppl_tb_write_reading copy();
    ppl_tb_write_reading clone = new();
    clone.owners = owners;
    clone.next_write = next_write;
    clone.next_sample = next_sample;
    clone.aw_beats = aw_beats;
    return clone;
  endfunction

  function longint unsigned write_of(ppl_tb_job job);
    return next_write.exists(job.serial) ? next_write[job.serial] : job.next_write;
  endfunction

  function int unsigned sample_of(ppl_tb_job job);
    return next_sample.exists(job.serial) ? next_sample[job.serial] : job.next_write_sample;
  endfunction

  function int unsigned beats_of(ppl_tb_job job);
    return aw_beats.exists(job.serial) ? aw_beats[job.serial] : job.out_aw_beats;
  endfunction

  function void take(ppl_tb_job job, longint unsigned addr, int unsigned len);
    int unsigned serial = job.serial;
    next_sample[serial] = sample_of(job) + 1;
    aw_beats[serial] = beats_of(job) + len + 1;
    next_write[serial] = addr + 16 * longint'(len + 1);
    owners.push_back(int'(serial));
  endfunction

  function void settle();
    next_write.delete();
    next_sample.delete();
    aw_beats.delete();
  endfunction
endclass

typedef ppl_tb_job ppl_tb_job_q[$];

class ppl_tb_scoreboard;
  // readings kept at most, the least preferred dropped first
  localparam int unsigned ReadingLimit = 32;

  ppl_tb_mem mem;
  longint unsigned seed;

  // rings as software set them up
  longint unsigned dring_base;
  longint unsigned cring_base;
  int unsigned dring_log2;
  int unsigned cring_log2;
  bit [15:0] posted_limit;
  bit [15:0] cring_cons;

  ppl_tb_job all_jobs[$];
  ppl_tb_job ring_jobs[$];
  ppl_tb_job slot_owner[int unsigned];
  int unsigned next_record;
  ppl_tb_job record_pending[$];
  int unsigned records_acked;
  int unsigned records_checked;
  int unsigned fetched_count;
  int unsigned jobs_checked;
  int unsigned samples_checked;

  // read bursts in AR order, and the jobs whose loads are still followed
  bit read_is_fetch[$];
  int unsigned read_beats_left[$];
  ppl_tb_reading readings[$];
  ppl_tb_job loaders[$];
  int unsigned shared_reads;
  int unsigned twin_reads;
  int unsigned readings_dropped;
  int unsigned most_readings = 1;

  // first presentation of the AW in flight, and the first output AWs checked against loads
  longint unsigned aw_presented;
  int unsigned first_writes_checked;

  // owner of each output burst in AW order, held until its data and then its response
  ppl_tb_job data_owner[$];
  ppl_tb_job response_owner[$];
  int unsigned ordered_writes;
  int unsigned contested_writes;

  // output AWs still without a job, oldest first, and the readings of them
  longint unsigned open_addr[$];
  int unsigned open_len[$];
  longint unsigned open_presented[$];
  ppl_tb_write_reading write_readings[$];
  int unsigned interleaved_writes;
  int unsigned write_readings_dropped;
  int unsigned most_write_readings = 1;

  function new(longint unsigned seed);
    ppl_tb_reading start = new();
    ppl_tb_write_reading first_write = new();
    this.seed = seed;
    readings.push_back(start);
    write_readings.push_back(first_write);
  endfunction

  function void clear_rings(longint unsigned dring_base, int unsigned dring_log2,
                            longint unsigned cring_base, int unsigned cring_log2);
    this.dring_base = dring_base;
    this.dring_log2 = dring_log2;
    this.cring_base = cring_base;
    this.cring_log2 = cring_log2;
    foreach (ring_jobs[k]) if (!ring_jobs[k].completed) ring_jobs[k].abandoned = 1;
    ring_jobs.delete();
    slot_owner.delete();
    record_pending.delete();
    posted_limit = 0;
    cring_cons = 0;
    next_record = 0;
    records_acked = 0;
    records_checked = 0;
    fetched_count = 0;
  endfunction

  function void on_reset();
    ppl_tb_reading start = new();
    ppl_tb_write_reading first_write = new();
    foreach (all_jobs[k]) if (!all_jobs[k].completed) all_jobs[k].abandoned = 1;
    record_pending.delete();
    data_owner.delete();
    response_owner.delete();
    open_addr.delete();
    open_len.delete();
    open_presented.delete();
    write_readings.delete();
    write_readings.push_back(first_write);
    read_is_fetch.delete();
    read_beats_left.delete();
    loaders.delete();
    readings.delete();
    readings.push_back(start);
  endfunction

  function longint unsigned dring_end();
    return dring_base + (longint'(32) << dring_log2);
  endfunction

  function longint unsigned cring_end();
    return cring_base + (longint'(16) << cring_log2);
  endfunction

  function void add(ppl_tb_job job);
    job.number = ring_jobs.size();
    job.serial = all_jobs.size();
    job.check_error = job.checks();
    job.next_write = job.dst_low();
    job.output_predecessors.delete();
    if (job.check_error == ErrNone) begin
      foreach (all_jobs[k]) begin
        ppl_tb_job earlier = all_jobs[k];
        if (earlier.abandoned || earlier.completed || earlier.check_error != ErrNone) continue;
        if (earlier.shares_output_word(job)) job.output_predecessors.push_back(earlier);
      end
    end
    ring_jobs.push_back(job);
    all_jobs.push_back(job);
    if (job.check_error == ErrNone) loaders.push_back(job);
    slot_owner[job.index%(1<<dring_log2)] = job;
  endfunction

  function ppl_tb_job find_dst(longint unsigned low, longint unsigned high);
    foreach (all_jobs[k]) begin
      ppl_tb_job job = all_jobs[k];
      if (job.abandoned || job.completed) continue;
      if (low < job.dst_end() && high > job.dst_low()) return job;
    end
    return null;
  endfunction

  // bus hooks
  function void on_ar(longint unsigned addr, int unsigned len, longint unsigned cycle,
                      longint unsigned presented);
    longint unsigned high = addr + 16 * longint'(len + 1);
    ppl_tb_job job;
    if (addr >= dring_base && addr < dring_end()) begin
      read_is_fetch.push_back(1);
      read_beats_left.push_back(len + 1);
      if (addr[4:0] != 0 || len % 2 != 1)
        ppl_tb_log::error($sformatf(
                          "descriptor fetch at 0x%010h len %0d splits a descriptor", addr, len));
      if (high > dring_end())
        ppl_tb_log::error($sformatf("descriptor fetch at 0x%010h runs past the ring end", addr));
      for (longint unsigned slot_addr = addr; slot_addr < high; slot_addr += 32) begin
        int unsigned slot = int'((slot_addr - dring_base) >> 5);
        if (!slot_owner.exists(slot)) begin
          ppl_tb_log::error($sformatf("fetch of descriptor slot %0d that was never posted", slot));
          continue;
        end
        job = slot_owner[slot];
        if (job.fetched || 16'(posted_limit - job.index) == 0 || 16'(posted_limit - job.index) > 16'h8000)
          ppl_tb_log::error($sformatf("fetch of descriptor slot %0d beyond DRING_PROD", slot));
      end
      return;
    end

    read_is_fetch.push_back(0);
    read_beats_left.push_back(len + 1);
    attribute_load(addr, len, presented);
  endfunction

  function void drop_finished_loaders();
    ppl_tb_job kept[$];
    bit finished = 0;
    foreach (loaders[l]) finished |= loaders[l].abandoned || loaders[l].completed;
    if (!finished) return;
    foreach (loaders[l]) begin
      if (!loaders[l].abandoned && !loaders[l].completed) kept.push_back(loaders[l]);
      else foreach (readings[r]) readings[r].forget(loaders[l].serial);
    end
    loaders = kept;
  endfunction

  // why a job whose next load burst this is may not present it now, or "" if it may
  function string load_hold(ppl_tb_reading reading, ppl_tb_job job, longint unsigned presented);
    int unsigned serial = job.serial;
    if (!job.fetched) return $sformatf("%s: load before its descriptor", job.describe());
    if (job.desc.fence && reading.taken_by(serial) == 0) return fence_hold(job, presented);
    if (reading.failed_at.exists(serial) && presented > reading.failed_at[serial] + LoadStopCycles)
      return $sformatf(
          "%s: read burst first presented %0d cycles after the load error",
          job.describe(),
          presented - reading.failed_at[serial]
      );
    return "";
  endfunction

  // a fenced load waits for the record response of every earlier job on the ring
  function string fence_hold(ppl_tb_job job, longint unsigned presented);
    for (int unsigned k = 0; k < job.number; k++) begin
      ppl_tb_job earlier = ring_jobs[k];
      if (earlier.abandoned) continue;
      if (!earlier.record_acked || earlier.record_b_cycle >= presented)
        return $sformatf(
            "%s: input read presented in cycle %0d before the record response of %s",
            job.describe(),
            presented,
            earlier.describe()
        );
    end
    return "";
  endfunction

  // Each reading gives the burst to every job whose next load burst it is and that may
  // present it. Twins, whose loads are identical from here on, each take it in a reading of
  // their own, because an R error, an output AW or a record can still tell them apart.
  // Readings are kept in order of preference, the earliest job first.
  function void attribute_load(longint unsigned addr, int unsigned len, longint unsigned presented);
    ppl_tb_reading next[$];
    bit seen[string];
    string hold = "";
    bit shared = 0;
    bit twins = 0;

    drop_finished_loaders();
    for (int pass = 0; pass < 2 && next.size() == 0; pass++) begin
      if (pass == 1 && hold == "") break;
      foreach (readings[r]) begin
        ppl_tb_reading reading = readings[r];
        ppl_tb_job takers[$];
        foreach (loaders[l]) begin
          ppl_tb_job job = loaders[l];
          string why;
          bit twin = 0;
          if (!job.may_read() || !job.load_burst_is(reading.taken_by(job.serial), addr, len))
            continue;
          why = load_hold(reading, job, presented);
          if (why != "" && hold == "") hold = why;
          if (why != "" && pass == 0) continue;
          foreach (takers[t])
          if (takers[t].same_load_from(
                  reading.taken_by(takers[t].serial), job, reading.taken_by(job.serial)
              ))
            twin = 1;
          if (takers.size() > 0) shared = 1;
          if (twin) twins = 1;
          takers.push_back(job);
        end
        foreach (takers[t]) begin
          ppl_tb_reading branch = (takers.size() == 1) ? reading : reading.copy();
          branch.take(takers[t].serial, len, presented);
          next.push_back(branch);
        end
      end

      // a job that may not present the burst yet still takes it, after the error
      if (pass == 0 && next.size() == 0 && hold != "") ppl_tb_log::error(hold);
    end
    if (shared) shared_reads++;
    if (twins) twin_reads++;

    // readings that now agree in every count and cycle are one
    if (next.size() > 1) begin
      ppl_tb_reading distinct[$];
      foreach (next[n]) begin
        string key = next[n].key();
        if (seen.exists(key)) continue;
        seen[key] = 1;
        distinct.push_back(next[n]);
      end
      next = distinct;
    end

    if (next.size() == 0) begin
      report_stray_read(addr, len);
      foreach (readings[r]) readings[r].owners.push_back(-1);
      publish_loads();
      return;
    end
    if (next.size() > most_readings) most_readings = next.size();
    if (next.size() > ReadingLimit) begin
      readings_dropped += next.size() - ReadingLimit;
      next = next[0:ReadingLimit-1];
    end
    if (readings.size() == 1 && next.size() == 1) begin
      readings = next;
      publish_loads(next[0].owners[$]);
      return;
    end
    readings = next;
    publish_loads();
  endfunction

  // no job takes the burst, so the job whose input span holds it says why
  function void report_stray_read(longint unsigned addr, int unsigned len);
    longint unsigned high = addr + 16 * longint'(len + 1);
    string dropped = (readings_dropped > 0) ? $sformatf(
        " (%0d readings of earlier bursts dropped)", readings_dropped
    ) : "";
    foreach (all_jobs[k]) begin
      ppl_tb_job job = all_jobs[k];
      longint unsigned want_addr;
      int unsigned want_len;
      int unsigned taken;
      if (job.abandoned || job.completed || addr >= job.src_end() || high <= job.src_low())
        continue;
      if (!job.may_read()) begin
        ppl_tb_log::error(
            $sformatf(
            "%s: read issued for a rejected job (code %0d)", job.describe(), job.final_error()));
        return;
      end
      taken = readings[0].taken_by(job.serial);
      if (taken >= job.load_bursts()) continue;
      job.load_burst(taken, want_addr, want_len);
      ppl_tb_log::error($sformatf(
                        "%s: read burst 0x%010h len %0d, expected the one at 0x%010h len %0d%s",
                        job.describe(),
                        addr,
                        len,
                        want_addr,
                        want_len,
                        dropped
                        ));
      return;
    end
    ppl_tb_log::error(
        $sformatf(
        "read of 0x%010h len %0d outside every ring and unfinished load%s", addr, len, dropped));
  endfunction

  // the jobs show the preferred reading, only one job where no other can have changed
  function void publish_loads(int only = -1);
    if (only >= 0) publish_load(all_jobs[only]);
    else foreach (loaders[l]) publish_load(loaders[l]);
  endfunction

  function void publish_load(ppl_tb_job job);
    ppl_tb_reading reading = readings[0];
    int unsigned   serial = job.serial;
    job.load_started = reading.taken.exists(serial);
    job.first_ar_cycle = job.load_started ? reading.first_presented[serial] : 0;
    job.read_beats = job.load_started ? reading.issued[serial] : 0;
    job.load_error = reading.failed_at.exists(serial);
    job.load_error_cycle = job.load_error ? reading.failed_at[serial] : 0;
  endfunction

  // readings that break a rule of the specification are dropped, and an error is due
  // only when none is left
  function void keep_readings(bit keep[$], string why);
    ppl_tb_reading kept[$];
    foreach (readings[r]) if (keep[r]) kept.push_back(readings[r]);
    if (kept.size() == 0) begin
      if (why != "") ppl_tb_log::error(why);
      return;
    end
    readings = kept;
    publish_loads();
  endfunction

  // The first output AW of a job comes after every R beat of its own load and of every
  // earlier job's load. A load cut short by an R error ends with the bursts it issued, and
  // its own job writes no output.
  function void check_first_write(ppl_tb_job writer, longint unsigned presented);
    bit keep[$];
    string why = "";
    first_writes_checked++;
    foreach (readings[r]) begin
      ppl_tb_reading reading = readings[r];
      string broken = "";
      if (reading.failed_at.exists(writer.serial))
        broken = $sformatf(
            "%s: output AW presented in cycle %0d after an R error in its load",
            writer.describe(),
            presented
        );
      else
        foreach (loaders[l]) begin
          ppl_tb_job loader = loaders[l];
          int unsigned serial = loader.serial;
          int unsigned beats = reading.beats_of(serial);
          bit failed = reading.failed_at.exists(serial);
          int unsigned due = failed ? reading.issued[serial] : loader.in_beats();
          if (serial > writer.serial || !loader.may_read()) continue;
          if (beats == due && reading.last_beat[serial] < presented) continue;
          broken = $sformatf(
              "%s: first output AW presented in cycle %0d with %0d of %0d R beats of the load of %s taken, the last in cycle %0d",
              writer.describe(),
              presented,
              beats,
              due,
              loader.describe(),
              reading.last_beat.exists(
                  serial
              ) ? reading.last_beat[serial] : 0
          );
          break;
        end
      if (why == "") why = broken;
      keep.push_back(broken == "");
    end
    keep_readings(keep, why);
  endfunction

  // the record tells which of the jobs took the burst with the R error
  function void settle_load_error(ppl_tb_job job, bit failed);
    bit keep[$];
    if (readings.size() < 2) return;
    foreach (readings[r]) keep.push_back(readings[r].failed_at.exists(job.serial) == failed);
    keep_readings(keep, "");
  endfunction

  // Bursts go up through the span. Up to stride 4 each runs to the next 256-byte boundary
  // or the span end, and from stride 5 each is the single beat of the next sample.
  static function bit burst_in_order(longint unsigned addr, int unsigned len, int unsigned stride,
                                     longint unsigned expected, longint unsigned span_end,
                                     longint unsigned sample_addr);
    longint unsigned boundary = ((addr >> 8) + 1) << 8;
    longint unsigned burst_end = (boundary < span_end) ? boundary : span_end;
    if (stride >= 5) return len == 0 && addr == (sample_addr & ~longint'(15));
    return addr == expected && addr + 16 * longint'(len + 1) == burst_end;
  endfunction

  function void on_r(longint unsigned addr, logic [1:0] resp, longint unsigned cycle);
    ppl_tb_job job;
    bit fetch;
    bit last;
    int owner_of_beat;
    if (read_is_fetch.size() == 0) begin
      ppl_tb_log::error($sformatf("R beat at 0x%010h with no read burst outstanding", addr));
      return;
    end
    fetch = read_is_fetch[0];
    last  = --read_beats_left[0] == 0;
    if (last) begin
      void'(read_is_fetch.pop_front());
      void'(read_beats_left.pop_front());
    end

    if (fetch) begin
      int unsigned slot = int'((addr - dring_base) >> 5);
      if (!slot_owner.exists(slot)) return;
      job = slot_owner[slot];
      if (!job.fetched) fetched_count++;
      job.fetched = 1;
      if (resp != RespOkay) job.fetch_error = 1;
      return;
    end

    // the beat goes to the owner of the oldest load burst in every reading
    owner_of_beat = (readings[0].owners.size() > 0) ? readings[0].owners[0] : -1;
    foreach (readings[r]) begin
      ppl_tb_reading reading = readings[r];
      int owner = (reading.owners.size() > 0) ? reading.owners[0] : -1;
      if (last) void'(reading.owners.pop_front());
      if (owner < 0) continue;
      reading.beats[owner] = reading.beats_of(owner) + 1;
      reading.last_beat[owner] = cycle;
      if (resp != RespOkay && !reading.failed_at.exists(owner)) reading.failed_at[owner] = cycle;
    end
    if (readings.size() == 1 && owner_of_beat >= 0) publish_loads(owner_of_beat);
    else if (readings.size() > 1) publish_loads();
  endfunction

  function void on_aw(longint unsigned addr, int unsigned len, longint unsigned cycle);
    ppl_tb_job job;
    if (addr >= cring_base && addr < cring_end()) begin
      int unsigned slot = int'((addr - cring_base) >> 4);
      int unsigned size = 1 << cring_log2;
      if (len != 0) ppl_tb_log::error($sformatf("record write with len %0d", len));
      if (next_record >= ring_jobs.size() || ring_jobs[next_record].abandoned) begin
        ppl_tb_log::error($sformatf("record write to slot %0d with no job due", slot));
        return;
      end
      job = ring_jobs[next_record];
      if (slot != job.number % size)
        ppl_tb_log::error($sformatf("%s: record written to slot %0d", job.describe(), slot));
      if (16'(job.number - cring_cons) >= 16'(size))
        ppl_tb_log::error($sformatf(
                          "%s: record written while the ring was full (CRING_CONS %0d)",
                          job.describe(),
                          cring_cons
                          ));
      if (job.out_aw_beats != job.out_b_beats)
        ppl_tb_log::error(
            $sformatf("%s: record written before every output response returned", job.describe()));
      if (job.may_write() && job.out_aw_beats != job.out_beats())
        ppl_tb_log::error($sformatf(
                          "%s: record after %0d of %0d output beats",
                          job.describe(),
                          job.out_aw_beats,
                          job.out_beats()
                          ));
      job.record_written = 1;
      record_pending.push_back(job);
      next_record++;
      return;
    end

    attribute_write(addr, len);
  endfunction

  function void commit_write(int owner, longint unsigned addr, int unsigned len,
                             longint unsigned presented);
    ppl_tb_job job = (owner < 0) ? null : all_jobs[owner];
    data_owner.push_back(job);
    if (job == null) return;
    if (job.out_aw_beats == 0) check_first_write(job, presented);
    check_write(job, addr, len);
    if (job.output_predecessors.size() > 0) ordered_writes++;
    job.next_write = addr + 16 * longint'(len + 1);
    job.next_write_sample++;
    job.out_aw_beats += len + 1;
  endfunction

  // AWs that every reading gives to the same job are final, in AW order
  function void commit_writes();
    while (open_addr.size() > 0) begin
      int owner = write_readings[0].owners[0];
      bit agreed = 1;
      foreach (write_readings[r]) if (write_readings[r].owners[0] != owner) agreed = 0;
      if (!agreed) break;
      foreach (write_readings[r]) void'(write_readings[r].owners.pop_front());
      commit_write(owner, open_addr.pop_front(), open_len.pop_front(), open_presented.pop_front());
    end
    if (open_addr.size() == 0) write_readings[0].settle();
  endfunction

  // the strobes of the oldest open AW show whose samples it carries
  function void settle_write(logic [StrobeWidth-1:0] strb[$]);
    ppl_tb_write_reading kept[$];
    foreach (write_readings[r]) begin
      int owner = write_readings[r].owners[0];
      if (owner >= 0 && all_jobs[owner].strobes_fit(open_addr[0], open_len[0], strb))
        kept.push_back(write_readings[r]);
    end

    // with no fit the first reading stands, and the strobe checks report it
    if (kept.size() == 0) kept.push_back(write_readings[0]);
    write_readings = kept;
    commit_writes();
  endfunction

  // against the committed state, or against a reading's for a burst no reading explains
  function void check_write(ppl_tb_job job, longint unsigned addr, int unsigned len,
                            ppl_tb_write_reading reading = null);
    longint unsigned high = addr + 16 * longint'(len + 1);
    longint unsigned expected = (reading == null) ? job.next_write : reading.write_of(job);
    int unsigned sample = (reading == null) ? job.next_write_sample : reading.sample_of(job);
    if (high > job.dst_end() || addr < job.dst_low())
      ppl_tb_log::error(
          $sformatf(
          "%s: write burst 0x%010h len %0d leaves the output span", job.describe(), addr, len));
    if (!job.may_write())
      ppl_tb_log::error(
          $sformatf(
          "%s: output written for a failed job (code %0d)", job.describe(), job.final_error()));
    if (job.record_written)
      ppl_tb_log::error($sformatf("%s: output written after its record", job.describe()));
    if (!burst_in_order(
            addr, len, job.desc.dst_stride, expected, job.dst_end(), job.dst_sample_addr(sample)
        ))
      ppl_tb_log::error($sformatf(
                        "%s: write burst 0x%010h len %0d, expected the one at 0x%010h",
                        job.describe(),
                        addr,
                        len,
                        (job.desc.dst_stride >= 5) ? job.dst_sample_addr(
                            sample
                        ) : expected
                        ));
  endfunction

  function longint unsigned next_write_addr(ppl_tb_write_reading reading, ppl_tb_job job);
    if (job.desc.dst_stride >= 5)
      return job.dst_sample_addr(reading.sample_of(job)) & ~longint'(15);
    return reading.write_of(job);
  endfunction

  // whether some reading lets the job's load end without an R error
  function bit load_may_pass(ppl_tb_job job);
    if (!job.may_read()) return 0;
    foreach (readings[r]) if (!readings[r].failed_at.exists(job.serial)) return 1;
    return 0;
  endfunction

  function bit owes_in(ppl_tb_write_reading reading, ppl_tb_job job);
    if (job.abandoned || job.completed || !job.may_read()) return 0;
    return reading.beats_of(job) < job.out_beats() && load_may_pass(job);
  endfunction

  function ppl_tb_job_q claimants_in(ppl_tb_write_reading reading, longint unsigned addr,
                                     int unsigned len);
    ppl_tb_job_q claimants;
    foreach (all_jobs[k]) begin
      ppl_tb_job job = all_jobs[k];
      if (!owes_in(reading, job)) continue;
      if (burst_in_order(
              addr,
              len,
              job.desc.dst_stride,
              reading.write_of(
                  job
              ),
              job.dst_end(),
              job.dst_sample_addr(
                  reading.sample_of(job))
          ))
        claimants.push_back(job);
    end
    return claimants;
  endfunction

  // an earlier job that still owes output over one of this job's samples
  function ppl_tb_job output_blocker(ppl_tb_write_reading reading, ppl_tb_job job);
    foreach (job.output_predecessors[p])
    if (owes_in(reading, job.output_predecessors[p])) return job.output_predecessors[p];
    return null;
  endfunction

  // A burst can belong only to a job whose next output burst it is exactly. Overlapping
  // outputs are written in job order, so a claimant that shares a sample word with an
  // earlier job still owing bursts cannot own it. Claimants that share no word are not
  // ordered, and each takes the burst in a reading of its own.
  function void attribute_write(longint unsigned addr, int unsigned len);
    ppl_tb_write_reading next[$];
    ppl_tb_job_q claimants;
    ppl_tb_job blocker;
    bit contested = 0;
    bit interleaved = 0;

    foreach (write_readings[r]) begin
      ppl_tb_write_reading reading = write_readings[r];
      ppl_tb_job free[$];
      claimants = claimants_in(reading, addr, len);
      foreach (claimants[c])
      if (output_blocker(reading, claimants[c]) == null) free.push_back(claimants[c]);
      if (claimants.size() > 1) contested = 1;
      if (free.size() > 1) interleaved = 1;
      foreach (free[f]) begin
        ppl_tb_write_reading branch = (free.size() == 1) ? reading : reading.copy();
        branch.take(free[f], addr, len);
        next.push_back(branch);
      end
    end
    if (contested) contested_writes++;
    if (interleaved) interleaved_writes++;
    open_addr.push_back(addr);
    open_len.push_back(len);
    open_presented.push_back(aw_presented);

    if (next.size() > 0) begin
      if (next.size() > most_write_readings) most_write_readings = next.size();
      if (next.size() > ReadingLimit) begin
        write_readings_dropped += next.size() - ReadingLimit;
        next = next[0:ReadingLimit-1];
      end
      write_readings = next;
      commit_writes();
      return;
    end

    // no reading explains the burst, so the first one says why
    claimants = claimants_in(write_readings[0], addr, len);
    if (claimants.size() == 0) begin
      report_stray(addr, len);
      foreach (write_readings[r]) write_readings[r].owners.push_back(-1);
      commit_writes();
      return;
    end
    blocker = output_blocker(write_readings[0], claimants[0]);
    ppl_tb_log::error($sformatf(
                      "%s: write burst 0x%010h len %0d presented while %s, whose output it overlaps, still owes the burst at 0x%010h",
                      claimants[0].describe(),
                      addr,
                      len,
                      blocker.describe(),
                      next_write_addr(
                          write_readings[0], blocker
                      )
                      ));
    write_readings = write_readings[0:0];
    write_readings[0].take(claimants[0], addr, len);
    commit_writes();
  endfunction

  // no job claims the burst, so the job whose span holds it says why
  function void report_stray(longint unsigned addr, int unsigned len);
    ppl_tb_job job = find_dst(addr, addr + 16 * longint'(len + 1));
    if (job == null) begin
      ppl_tb_log::error(
          $sformatf("write of 0x%010h len %0d outside every ring and active output", addr, len));
      return;
    end
    check_write(job, addr, len, write_readings[0]);
  endfunction

  function void on_b(longint unsigned addr, int unsigned len, logic [1:0] resp,
                     longint unsigned cycle);
    ppl_tb_job job;
    if (addr >= cring_base && addr < cring_end()) begin
      if (record_pending.size() == 0) return;
      job = record_pending.pop_front();
      job.record_b_cycle = cycle;
      job.record_acked = 1;
      job.record_error = resp != RespOkay;
      records_acked++;
      return;
    end
    if (response_owner.size() == 0) return;
    job = response_owner.pop_front();
    if (job == null) return;
    job.out_b_beats += len + 1;
    if (resp != RespOkay) job.drain_error = 1;
  endfunction

  // strobes only on whole samples of the job, and on every byte of a record
  function void on_data(longint unsigned addr, int unsigned len, logic [StrobeWidth-1:0] strb[$],
                        logic [DataWidth-1:0] data[$]);
    bit record = addr >= cring_base && addr < cring_end();
    ppl_tb_job job = null;
    if (!record) begin
      if (data_owner.size() == 0 && open_addr.size() > 0) settle_write(strb);
      if (data_owner.size() != 0) job = data_owner.pop_front();
      response_owner.push_back(job);
    end
    for (int unsigned beat = 0; beat <= len; beat++) begin
      if (strb[beat] == 0)
        ppl_tb_log::error($sformatf(
                          "write beat at 0x%010h with every strobe clear", addr + 16 * beat));
      for (int unsigned lane = 0; lane < 4; lane++) begin
        longint unsigned word = addr + 16 * beat + 4 * lane;
        logic [3:0] mask = strb[beat][4*lane+:4];
        int unsigned k;
        bit sample = 0;
        if (job != null) sample = job.dst_sample_at(word, k);
        if (mask != 4'hF && (record || mask != 0))
          ppl_tb_log::error($sformatf("strobes %b on the word at 0x%010h", mask, word));
        if (mask != 0 && !record && !sample)
          ppl_tb_log::error($sformatf("strobes set on 0x%010h, which holds no output sample", word
                            ));

        // sample of the burst's own job
        if (mask != 0 && sample) begin
          job.out_count[k] = (job.out_count.exists(k) ? job.out_count[k] : 0) + 1;
          job.out_mask[k]  = (job.out_mask.exists(k) ? job.out_mask[k] : 4'b0) | mask;
          job.out_data[k]  = data[beat][32*lane+:32];
          if (mask == 4'hF) mem.claim(word);
        end
      end
    end
  endfunction

  function void prediction(ppl_tb_job job);
    if (job.predicted) return;
    job.samples.delete();
    for (int unsigned n = 0; n < job.span_size(); n++)
    job.samples.push_back(mem.read_word(job.src_sample_addr(n)));
    ppl_tb_predict::run(job);
    job.predicted = 1;
  endfunction

  // software found record number `number`, good or failed
  function void check_record(int unsigned number, bit failed, bit [127:0] bits);
    ppl_cpl_t record = bits;
    ppl_tb_job job;
    ppl_err_e code;
    bit valid_result;
    string who;

    if (number >= ring_jobs.size()) begin
      ppl_tb_log::error($sformatf(
                        "record %0d found but only %0d jobs posted", number, ring_jobs.size()));
      return;
    end
    job = ring_jobs[number];
    who = job.describe();
    if (job.completed) ppl_tb_log::error($sformatf("%s: record consumed twice", who));
    job.completed   = 1;
    job.record_bits = bits;
    records_checked++;

    if (!job.record_written) begin
      ppl_tb_log::error($sformatf("%s: record seen before its write", who));
      return;
    end
    if (failed) begin
      if (!job.record_error)
        ppl_tb_log::error($sformatf("%s: record slot not updated though the write was OKAY", who));
      return;
    end
    if (job.record_error) begin
      ppl_tb_log::error($sformatf("%s: failed record write still changed the slot", who));
      return;
    end

    if (job.may_read()) settle_load_error(job, record.error == ErrLoad);
    prediction(job);
    code = job.final_error();
    valid_result = code == ErrNone || code == ErrDrain;
    compare(who, "PHASE", record.phase, !number[cring_log2]);
    compare(who, "ERROR", record.error, code);
    compare(who, "TAG", record.tag, (code == ErrFetch) ? 16'h0 : job.desc.tag);
    compare(who, "DESC_INDEX", record.desc_index, job.index);
    compare(who, "EXPONENT", record.exponent, valid_result ? job.exponent : 0);
    compare(who, "PEAK", record.peak, valid_result ? job.peak : 0);
    compare(who, "SAT_COUNT", record.sat_count, valid_result ? job.sat_count : 0);
    compare(who, "reserved bits", {record.reserved_phase, record.reserved0, record.reserved1}, 0);
    compare(who, "word 3", record.reserved3, 0);
    if (valid_result && job.desc.mode == ModeDynamic)
      compare(who, "dynamic SAT_COUNT", record.sat_count, 0);

    if (valid_result) check_output(job, record);
    else check_untouched(job);
    jobs_checked++;
  endfunction

  function void compare(string who, string field, longint value, longint expected);
    if (value != expected)
      ppl_tb_log::error($sformatf("%s: %s is %0d, expected %0d", who, field, value, expected));
  endfunction

  function void check_output(ppl_tb_job job, ppl_cpl_t record);
    int unsigned largest = 0;
    if (job.read_beats != job.in_beats())
      ppl_tb_log::error(
          $sformatf(
          "%s: %0d input beats read, expected %0d", job.describe(), job.read_beats, job.in_beats()
          ));
    check_guards(job);
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      ppl_sample_t seen;
      ppl_sample_t want = job.expected[k];
      int unsigned count = job.out_count.exists(k) ? job.out_count[k] : 0;
      if (count != 1 || job.out_mask[k] != 4'hF) begin
        ppl_tb_log::error($sformatf(
                          "%s: output sample %0d written %0d times with strobes %b",
                          job.describe(),
                          k,
                          count,
                          job.out_mask.exists(
                              k
                          ) ? job.out_mask[k] : 4'b0
                          ));
        return;
      end
      seen = job.out_data[k];
      if (seen != want) begin
        string line = $sformatf(
            "mismatch: size %0d %s mode %0d seed %0d sample %0d expected (%0d, %0d) seen (%0d, %0d)",
            job.full_size(),
            job.desc.inverse ? "inverse" : "forward",
            int'(job.desc.mode),
            seed,
            k,
            int'(want.i),
            int'(want.q),
            int'(seen.i),
            int'(seen.q)
        );
        if (!ppl_tb_log::mismatch_printed) $display("%s", line);
        ppl_tb_log::mismatch_printed = 1;
        ppl_tb_log::error($sformatf("%s: %s", job.describe(), line));
        return;
      end
      if (magnitude(seen.i) > largest) largest = magnitude(seen.i);
      if (magnitude(seen.q) > largest) largest = magnitude(seen.q);
      samples_checked++;
    end
    if (record.peak != largest)
      ppl_tb_log::error(
          $sformatf("%s: PEAK %0d but the output peak is %0d", job.describe(), record.peak, largest
          ));
  endfunction

  // Words between output samples keep their fill, and nothing was offered there. A guard
  // word can be a sample of another job whose output overlaps, and only that job's own
  // writes may land on it.
  function void check_guards(ppl_tb_job job);
    foreach (job.guards[addr]) begin
      bit stray = mem.offered(addr) != mem.claimed(addr);
      bit changed = mem.claimed(addr) == 0 && mem.read_word(addr) != job.guards[addr];
      if (stray || changed) begin
        ppl_tb_log::error($sformatf(
                          "%s: word 0x%010h between output samples changed to 0x%08h",
                          job.describe(),
                          addr,
                          mem.read_word(
                              addr
                          )
                          ));
        return;
      end
    end
  endfunction

  static function int unsigned magnitude(logic signed [15:0] value);
    return (value < 0) ? int'(-int'(value)) : int'(value);
  endfunction

  function void check_untouched(ppl_tb_job job);
    int unsigned written = 0;
    if (job.final_error() != ErrLoad && job.read_beats != 0)
      ppl_tb_log::error(
          $sformatf("%s: %0d input beats read for a rejected job", job.describe(), job.read_beats));
    if (job.dst_high() > (longint'(1) << AddrWidth)) return;
    check_guards(job);
    for (int unsigned k = 0; k < job.span_size(); k++)
    if (mem.offered(job.dst_sample_addr(k)) != mem.claimed(job.dst_sample_addr(k))) written++;
    if (written != 0)
      ppl_tb_log::error($sformatf(
                        "%s: %0d output words written for a failed job", job.describe(), written));
  endfunction

  // output still in memory, for jobs that completed before a reset
  function void recheck(ppl_tb_job job);
    if (!job.completed || job.final_error() != ErrNone) return;
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      longint unsigned addr = job.dst_sample_addr(k);
      if (mem.read_word(addr) != mem.offered_data[addr>>2]) begin
        ppl_tb_log::error($sformatf("%s: output sample %0d changed after reset", job.describe(), k
                          ));
        return;
      end
    end
  endfunction

  function int unsigned outstanding_jobs();
    int unsigned count = 0;
    foreach (ring_jobs[k]) if (!ring_jobs[k].completed && !ring_jobs[k].abandoned) count++;
    return count;
  endfunction
endclass
