class ppl_test_reset extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("reset", env);
  endfunction

  task check_reset_values(logic [31:0] ctrl);
    env.sw.expect_reg(RegCtrl, ctrl);
    env.sw.expect_reg(RegStatus, 32'h2);
    env.sw.expect_reg(RegDringBaseLo, 0);
    env.sw.expect_reg(RegDringSize, 4);
    env.sw.expect_reg(RegDringProd, 0);
    env.sw.expect_reg(RegDringCons, 0);
    env.sw.expect_reg(RegCringSize, 4);
    env.sw.expect_reg(RegCringProd, 0);
    env.sw.expect_reg(RegCringCons, 0);
    env.sw.expect_reg(RegIrqStatus, 0);
    env.sw.expect_reg(RegErrStatus, 0);
    env.sw.expect_reg(RegErrCount, 0);
  endtask

  // A job without its record in memory leaves each sample old or final and the words
  // between samples as they were. A slot holds its old contents or one whole record.
  function void check_memory_after_reset(int unsigned round, ppl_tb_job queued[$],
                                         bit [31:0] old_words[longint unsigned],
                                         bit [127:0] old_slots[$]);
    int unsigned slots = 1 << env.sw.cring_log2;
    int unsigned unread = 0;
    int unsigned written = 0;
    int unsigned recorded = 0;

    foreach (queued[j]) begin
      ppl_tb_job job = queued[j];
      bit has_record;
      string note = "";
      if (job.completed) continue;
      env.sb.prediction(job);
      has_record = env.sw.slot_bits(16'(job.number)) ==
          ppl_tb_record_of(job, job.number, env.sw.cring_log2);
      if (has_record) begin
        recorded++;
        note = ", and the record is written";
      end
      unread++;
      for (int unsigned k = 0; k < job.span_size(); k++) begin
        longint unsigned addr = job.dst_sample_addr(k);
        bit [31:0] seen = env.mem.read_word(addr);
        if (seen == job.expected[k]) begin
          written++;
          continue;
        end
        if (has_record || seen != old_words[addr]) begin
          ppl_tb_log::error($sformatf(
                            "%s: after reset output sample %0d holds 0x%08h, old 0x%08h, expected 0x%08h%s",
                            job.describe(),
                            k,
                            seen,
                            old_words[addr],
                            job.expected[k],
                            note
                            ));
          break;
        end
      end
      foreach (job.guards[addr]) begin
        if (env.mem.read_word(addr) != job.guards[addr]) begin
          ppl_tb_log::error($sformatf(
                            "%s: after reset the word at 0x%010h between output samples holds 0x%08h",
                            job.describe(),
                            addr,
                            env.mem.read_word(
                                addr
                            )
                            ));
          break;
        end
      end
    end

    // only the first unconsumed job of a slot can have written it
    for (int unsigned slot = 0; slot < slots; slot++) begin
      bit [127:0] old = old_slots[slot];
      bit [127:0] seen = env.sw.slot_bits(16'(slot));
      ppl_tb_job due = null;
      foreach (queued[j]) begin
        if (queued[j].number % slots != slot) continue;
        if (queued[j].completed) old = queued[j].record_bits;
        else if (due == null) due = queued[j];
      end
      if (seen != old && (due == null || seen != ppl_tb_record_of(
              due, due.number, env.sw.cring_log2
          )))
        ppl_tb_log::error($sformatf(
                          "after reset record slot %0d holds 0x%032h, neither its old contents 0x%032h nor the whole record of %s",
                          slot,
                          seen,
                          old,
                          (due == null) ? "any job" : due.describe()
                          ));
    end
    $display(
        "reset: round %0d leaves %0d jobs unread, with %0d output samples and %0d records in memory",
        round, unread, written, recorded);
  endfunction

  // reset with jobs queued, at one of four moments
  task reset_in_flight(int unsigned round);
    ppl_tb_job jobs[$];
    ppl_tb_job queued[$];
    bit [31:0] old_words[longint unsigned];
    bit [127:0] old_slots[$];
    ppl_tb_lite_txn first = new();
    int unsigned writes_before = env.mem.writes_issued;
    ppl_tb_size_t sizes[$] = '{
        ppl_tb_sizes::make(12),
        ppl_tb_sizes::make(3, 4, 1),
        ppl_tb_sizes::make(10),
        ppl_tb_sizes::make(12),
        ppl_tb_sizes::make(2, 6),
        ppl_tb_sizes::make(12),
        ppl_tb_sizes::make(9, 1),
        ppl_tb_sizes::make(11)
    };
    int unsigned random_moment = env.rng.range(0, 20000);
    string moment;
    bit reached = 0;

    env.setup_rings(4, (round % 4 == 2) ? 1 : 4);
    env.sw.enable(1, 1);
    // strided and fixed-mode jobs sit in the queue too
    foreach (sizes[k]) begin
      ppl_tb_job job;
      if (k % 3 == 1) job = env.gen.strided(sizes[k], env.rng.chance(50));
      else job = env.gen.legal_size(sizes[k], env.rng.chance(50));
      if (k == 5) env.gen.fixed_schedule(job);
      env.sw.post(job);
      queued.push_back(job);
      for (int unsigned n = 0; n < job.span_size(); n++)
      old_words[job.dst_sample_addr(n)] = env.mem.read_word(job.dst_sample_addr(n));
    end
    for (int unsigned slot = 0; slot < (1 << env.sw.cring_log2); slot++)
      old_slots.push_back(env.sw.slot_bits(16'(slot)));
    env.sw.kick();

    for (int unsigned wait_cycles = 0; wait_cycles < 200000 && !reached; wait_cycles++) begin
      env.cycles(1);
      case (round % 4)
        0: begin
          moment = "with output under way and reads outstanding";
          reached = env.mem.writes_issued > writes_before + round * 8 &&
              env.mem.read_outstanding() > 0;
        end
        1: begin
          moment  = "during the first descriptor fetch";
          reached = env.sb.fetched_count == 0 && env.mem.read_outstanding() > 0;
        end
        2: begin
          moment  = "with the completion ring full";
          reached = env.sb.records_acked == 2 && wait_cycles > 20000;
        end
        default: begin
          moment  = "at a random cycle";
          reached = wait_cycles == random_moment;
        end
      endcase
    end
    fail_if(!reached, $sformatf("round %0d never reached the moment to reset %s", round, moment));
    $display("reset: round %0d resets %s, %0d reads and %0d writes outstanding, %0d records", round,
             moment, env.mem.read_outstanding(), env.mem.write_outstanding(), env.sb.records_acked);

    // a register read cut short by the reset
    if (round % 3 == 2) begin
      ppl_tb_lite_txn cut = new();
      cut.addr = RegStatus;
      env.lite.post(cut);
      env.cycles(env.rng.range(0, 2));
    end
    env.assert_reset();

    // an access offered together with the reset release
    first.write = round[0];
    first.addr  = round[0] ? RegCtrl : RegId;
    first.data  = 32'h6;
    first.eager = 1;
    env.lite.post(first);
    env.cycles(env.rng.range(2, 6));
    fail_if(env.mem.read_outstanding() != 0 || env.mem.write_outstanding() != 0,
            "memory port kept bursts through reset");
    env.release_reset();
    while (!first.done) env.cycles(1);
    fail_if(first.accept_cycle != env.release_cycle, $sformatf(
            "first access accepted in cycle %0d, reset ended before cycle %0d",
            first.accept_cycle,
            env.release_cycle
            ));
    fail_if(first.resp != RespOkay, "first access after reset failed");
    if (!first.write)
      fail_if(first.rdata != IdValue, $sformatf("ID read 0x%08h after reset", first.rdata));
    check_reset_values(round[0] ? 32'h6 : 32'h0);
    check_memory_after_reset(round, queued, old_words, old_slots);

    // fresh jobs on fresh rings
    env.setup_rings(3, 3);
    env.sw.enable();
    for (int unsigned k = 0; k < 5; k++) jobs.push_back(env.gen.random_legal());
    jobs.push_back(env.gen.strided(env.gen.random_precoding_size(), env.rng.chance(50)));
    env.sw.run_jobs(jobs, 2);
    expect_success(jobs);
  endtask

  // clear ENABLE, wait for IDLE, then reset with the memory kept
  task quiesce_then_reset();
    ppl_tb_job jobs[$];
    ppl_tb_job again[$];
    logic [31:0] value;
    int unsigned fetched;

    env.setup_rings(5, 5);
    env.sw.enable();
    for (int unsigned k = 0; k < 20; k++) begin
      env.gen.start("gauss");
      env.gen.item.c_size_weight.constraint_mode(0);
      if (!env.gen.item.randomize() with {
            p2 >= 9;
            p3 == 0;
          })
        env.gen.draw_failed("FFT of 512 points or more");
      jobs.push_back(env.gen.finish());
      env.sw.post(jobs[k]);
      if (k == 3) env.sw.kick();
    end
    env.cycles(env.rng.range(1500, 4000));
    env.sw.kick();
    env.cycles(env.rng.range(0, 60));
    env.sw.disable_engine();
    env.sw.wait_idle();
    env.sw.read_reg(RegDringCons, value);
    fetched = value[15:0];
    $display("reset: quiesced with %0d of %0d descriptors fetched", fetched, jobs.size());
    fail_if(fetched == 0 || fetched == jobs.size(), "quiesce did not split the queue");
    env.sw.expect_reg(RegCringProd, fetched);

    // every fetched job has its record, the rest are never touched
    while (env.sw.consumed != fetched) begin
      int unsigned handled;
      env.sw.producer_pass(handled);
      if (handled == 0) break;
    end
    fail_if(env.sw.consumed != fetched, "records missing after STATUS.IDLE");
    for (int unsigned k = fetched; k < jobs.size(); k++) jobs[k].abandoned = 1;

    env.reset(4);
    check_reset_values(0);
    for (int unsigned k = 0; k < fetched; k++) env.sb.recheck(jobs[k]);

    // the unfetched descriptors run after reset
    env.setup_rings(4, 4);
    env.sw.enable();
    for (int unsigned k = fetched; k < jobs.size(); k++) begin
      ppl_tb_job job = new();
      job.desc = jobs[k].desc;
      job.stimulus = jobs[k].stimulus;
      again.push_back(job);
    end
    env.sw.run_jobs(again);
  endtask

  task body();
    for (int unsigned round = 0; round < 10; round++) reset_in_flight(round);
    quiesce_then_reset();
  endtask
endclass
