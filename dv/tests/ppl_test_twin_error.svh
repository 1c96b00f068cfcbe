class ppl_test_twin_error extends ppl_tb_test;
  int unsigned later_charged;
  int unsigned twin_rounds;

  function new(ppl_tb_env env);
    super.new("twin_error", env);
  endfunction

  function int unsigned stride_of_class(int unsigned stride_class);
    case (stride_class)
      0: return 1;
      1: return env.rng.range(2, 4);
      default: return env.rng.range(5, 40);
    endcase
  endfunction

  // Twins read one input buffer with one stride and differ in direction, mode, output
  // stride or place, so that a record charged to the wrong twin shows.
  function void make_twins(int unsigned round, int unsigned count, ref ppl_tb_job twins[$]);
    int unsigned  stride = stride_of_class(round % 3);
    ppl_tb_size_t size = env.gen.random_size((stride >= 5) ? 256 : 1024);
    for (int unsigned t = 0; t < count; t++) begin
      ppl_tb_job job = env.gen.legal_size(
          size, env.rng.chance(50), "gauss", 0, stride, stride_of_class(env.rng.range(0, 2))
      );
      if (t > 0) begin
        job.desc.src_addr = twins[0].desc.src_addr;
        job.stimulus = $sformatf("twin of tag 0x%04h", twins[0].desc.tag);
      end
      if (env.rng.chance(25)) env.gen.fixed_schedule(job);
      twins.push_back(job);
    end
  endfunction

  // The fault hits the load burst that covers one input beat, on its first or a later read,
  // so it can fall on any twin.
  function ppl_tb_fault twin_fault(ppl_tb_job first, int unsigned skip);
    ppl_tb_fault fault = env.fault_on(first);
    if (!fault.randomize() with {target == FaultLoad;})
      ppl_tb_log::error("randomize() found no load fault");
    fault.skip = skip;
    env.mem.add_fault(fault);
    return fault;
  endfunction

  // The specification lets an engine load a later twin first, which the engine under test
  // may never do. Such a bus is played to a scoreboard of its own, with the R error in the
  // later twin's first burst, and both records and every output sample must pass.
  function void replay_later_twin_first();
    ppl_tb_scoreboard board = new(env.seed);
    ppl_tb_job twins[$];
    longint unsigned dring = 40'h7E_0000_0000;
    longint unsigned cring = 40'h7F_0000_0000;
    longint unsigned cycle = 100;
    int unsigned errors_before = ppl_tb_log::errors;

    board.mem = env.mem;
    board.clear_rings(dring, 4, cring, 4);
    for (int unsigned t = 0; t < 2; t++) begin
      ppl_tb_job job = env.gen.legal(7, t[0]);
      if (t > 0) job.desc.src_addr = twins[0].desc.src_addr;
      job.index = 16'(t);
      board.add(job);
      job.fetched = 1;
      twins.push_back(job);
    end

    // the later twin's first burst fails in its middle beat, then the earlier twin loads
    for (int unsigned k = 0; k < twins[0].load_bursts(); k++) begin
      longint unsigned addr;
      int unsigned len;
      twins[0].load_burst(k, addr, len);
      if (k == 0) play_read(board, addr, len, int'(len / 2), cycle);
      play_read(board, addr, len, -1, cycle);
    end

    board.prediction(twins[0]);
    play_output(board, twins[0], cycle);
    play_record(board, twins[0], ErrNone, cycle);
    play_record(board, twins[1], ErrLoad, cycle);

    fail_if(board.jobs_checked != 2 || board.samples_checked != 128, $sformatf(
            "replay: %0d records and %0d samples checked, expected 2 and 128",
            board.jobs_checked,
            board.samples_checked
            ));
    fail_if(ppl_tb_log::errors != errors_before, "replay: the scoreboard rejected a legal bus");
    $display("twin_error: replay of a later twin loaded first, %0d readings at most",
             board.most_readings);
  endfunction

  function void play_read(ppl_tb_scoreboard board, longint unsigned addr, int unsigned len,
                          int failing_beat, ref longint unsigned cycle);
    board.on_ar(addr, len, cycle, cycle);
    for (int unsigned beat = 0; beat <= len; beat++) begin
      cycle += 1;
      board.on_r(addr + 16 * beat, (int'(beat) == failing_beat) ? RespSlvErr : RespOkay, cycle);
    end
    cycle += 4;
  endfunction

  function void play_output(ppl_tb_scoreboard board, ppl_tb_job job, ref longint unsigned cycle);
    longint unsigned addr = job.dst_low();
    int unsigned sample = 0;
    while (addr < job.dst_end()) begin
      longint unsigned boundary = ((addr >> 8) + 1) << 8;
      longint unsigned burst_end = (boundary < job.dst_end()) ? boundary : job.dst_end();
      int unsigned len = int'((burst_end - addr) >> 4) - 1;
      logic [StrobeWidth-1:0] strb[$];
      logic [DataWidth-1:0] data[$];
      for (int unsigned beat = 0; beat <= len; beat++) begin
        logic [DataWidth-1:0] word = '0;
        for (int unsigned lane = 0; lane < 4; lane++) word[32*lane+:32] = job.expected[sample ++];
        data.push_back(word);
        strb.push_back('1);
      end
      board.aw_presented = cycle;
      board.on_aw(addr, len, cycle);
      cycle += len + 2;
      board.on_data(addr, len, strb, data);
      cycle += 4;
      board.on_b(addr, len, RespOkay, cycle);
      addr = burst_end;
    end
  endfunction

  function void play_record(ppl_tb_scoreboard board, ppl_tb_job job, ppl_err_e code,
                            ref longint unsigned cycle);
    ppl_cpl_t record = '0;
    logic [StrobeWidth-1:0] strb[$];
    logic [DataWidth-1:0] data[$];
    longint unsigned addr = board.cring_base + 16 * longint'(job.number);
    record.phase = 1;
    record.error = code;
    record.tag = job.desc.tag;
    record.desc_index = job.index;
    if (code == ErrNone) begin
      record.exponent = job.exponent;
      record.peak = job.peak;
      record.sat_count = job.sat_count;
    end
    strb.push_back('1);
    data.push_back(record);
    board.aw_presented = cycle;
    board.on_aw(addr, 0, cycle);
    board.on_data(addr, 0, strb, data);
    cycle += 4;
    board.on_b(addr, 0, RespOkay, cycle);
    board.check_record(job.number, 0, record);
  endfunction

  task run_round(int unsigned round);
    ppl_tb_job twins[$];
    ppl_tb_job jobs[$];
    ppl_tb_job charged = null;
    ppl_tb_fault fault;
    int unsigned count = env.rng.range(2, 3);
    int unsigned skip = env.rng.range(0, count - 1);
    int unsigned failed = 0;
    int unsigned twins_before = env.sb.twin_reads;

    make_twins(round, count, twins);
    fault = twin_fault(twins[0], skip);

    // a job ahead keeps the load stage busy, so the twins queue up together
    if (env.rng.chance(50)) jobs.push_back(env.gen.random_legal());
    foreach (twins[t]) jobs.push_back(twins[t]);
    if (env.rng.chance(50)) jobs.push_back(env.gen.small_legal());
    env.sw.run_jobs(jobs);

    fail_if(fault.fired != 1, $sformatf("round %0d: load fault fired %0d times", round, fault.fired
            ));
    foreach (twins[t]) begin
      if (twins[t].final_error() == ErrLoad) begin
        failed++;
        charged = twins[t];
        if (t > 0) later_charged++;
      end
    end
    fail_if(failed != 1, $sformatf(
            "round %0d: %0d twins ended with LOAD after one R error", round, failed));
    foreach (jobs[j]) if (jobs[j] != charged) expect_success(jobs[j:j]);
    if (env.sb.twin_reads != twins_before) twin_rounds++;
    $display("twin_error: round %0d, %0d twins of %0d points at stride %0d, skip %0d, charged %s",
             round, count, twins[0].full_size(), twins[0].desc.src_stride, skip,
             (charged == null) ? "none" : charged.describe());
  endtask

  task body();
    replay_later_twin_first();
    env.setup_rings(5, 5);
    env.sw.enable();
    for (int unsigned round = 0; round < 6; round++) run_round(round);
    for (int unsigned round = 6; round < 18; round++) begin
      env.mem.set_random(env.rng);
      run_round(round);
    end

    fail_if(twin_rounds < 9, $sformatf(
            "only %0d of 18 rounds had a load burst that twins could take", twin_rounds));
    fail_if(later_charged == 0, "the R error never fell on a later twin");
    $display(
        "twin_error: %0d rounds with twin bursts, %0d errors on a later twin, %0d twin bursts, at most %0d readings, %0d dropped",
        twin_rounds, later_charged, env.sb.twin_reads, env.sb.most_readings,
        env.sb.readings_dropped);
  endtask
endclass
