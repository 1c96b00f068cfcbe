class ppl_test_fence extends ppl_tb_test;
  function new(ppl_tb_env env);
    super.new("fence", env);
  endfunction

  // a fenced job whose input is the output of the job before it
  function ppl_tb_job reader_of(ppl_tb_job writer, ppl_tb_size_t size);
    int unsigned input_stride = writer.desc.dst_stride;
    int unsigned output_stride = env.gen.random_stride();
    ppl_tb_job   job;
    env.gen.start("zero");
    env.gen.item.c_size_weight.constraint_mode(0);
    env.gen.item.vary_strides();
    env.gen.item.c_unfenced.constraint_mode(0);
    if (!env.gen.item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          src_stride == input_stride;
          dst_stride == output_stride;
          fence == 1;
        })
      env.gen.draw_failed("fenced reader");
    job = env.gen.finish();
    job.desc.src_addr = writer.desc.dst_addr;
    job.stimulus = "output of the job before";
    return job;
  endfunction

  // a fenced job of any size, rejected for a zero input stride if asked
  function ppl_tb_job fenced(bit rejected);
    env.gen.start("gauss");
    env.gen.item.c_unfenced.constraint_mode(0);
    env.gen.item.allow_rejection();
    if (!env.gen.item.randomize() with {
          fence == 1;
          inverse == 1;
          rejected -> first == CheckStride && src_stride == 0 && dst_stride == 1;
          !rejected -> first == CheckNone;
        })
      env.gen.draw_failed("fenced job");
    return env.gen.finish();
  endfunction

  // one job of a mixed stream, fenced about a third of the time
  function ppl_tb_job mixed(bit strided);
    env.gen.start("gauss");
    env.gen.item.c_unfenced.constraint_mode(0);
    if (strided) begin
      env.gen.item.vary_strides();
      env.gen.item.c_stride_weight.constraint_mode(1);
    end
    if (!env.gen.item.randomize() with {
          fence dist {
            0 := 65,
            1 := 35
          };
        })
      env.gen.draw_failed("job of the mixed stream");
    return env.gen.finish();
  endfunction

  task body();
    ppl_tb_job jobs[$];
    ppl_tb_job probe[$];
    ppl_tb_fault fault;
    longint unsigned plain_delay;
    longint unsigned fenced_delay;
    env.setup_rings(4, 4);
    env.sw.enable();

    // fenced reads of a long job's output, at stride 1 and above
    for (int unsigned round = 0; round < 4; round++) begin
      ppl_tb_size_t size = round[0] ? ppl_tb_sizes::make(3, 4, 1) : ppl_tb_sizes::make(12);
      int unsigned  stride = (round < 2) ? 1 : env.rng.range(2, 7);
      jobs.delete();
      jobs.push_back(env.gen.legal_size(size, round[1], "gauss", 0, 1, stride));
      jobs.push_back(reader_of(jobs[0], size));
      jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(jobs);
      expect_success(jobs);
    end

    // fenced jobs behind failed ones, including a LOAD failure
    env.mem.set_random(env.rng);
    for (int unsigned round = 0; round < 3; round++) begin
      jobs.delete();
      jobs.push_back(env.gen.rejected("mode"));
      jobs.push_back(env.gen.legal(12, 0, "gauss"));
      fault = env.fault_on(jobs[1]);
      if (!fault.randomize() with {target == FaultLoad;})
        ppl_tb_log::error("randomize() found no load fault");
      env.mem.add_fault(fault);
      jobs.push_back(env.gen.rejected("stride_dst"));
      jobs.push_back(fenced(round == 2));
      jobs.push_back(env.gen.small_legal());
      env.sw.run_jobs(jobs);
      fail_if(jobs[1].final_error() != ErrLoad, "load fault of the job before the fence missed");
      fail_if(jobs[3].final_error() != ((round == 2) ? ErrStride : ErrNone), $sformatf(
              "%s: ended with code %0d", jobs[3].describe(), jobs[3].final_error()));
    end

    // random fences in a stream of mixed jobs
    jobs.delete();
    for (int unsigned k = 0; k < 24; k++) jobs.push_back(mixed(env.rng.chance(30)));
    env.sw.run_jobs(jobs, env.rng.range(2, 8));
    expect_success(jobs);

    // on an idle engine a fenced job starts as soon as an unfenced one
    env.mem.set_performance();
    env.mem.latency_min = 20;
    env.mem.latency_max = 20;
    // a record found by its phase may still owe its write response, so the engine is idle
    // only once STATUS.IDLE is set
    probe.push_back(env.gen.legal(9, 0, "gauss"));
    env.sw.wait_idle();
    env.sw.run_jobs(probe);
    plain_delay = probe[0].first_ar_cycle - env.sw.kick_cycle;
    probe.delete();
    env.gen.start("gauss");
    env.gen.item.c_size_weight.constraint_mode(0);
    env.gen.item.c_unfenced.constraint_mode(0);
    if (!env.gen.item.randomize() with {
          p2 == 9;
          p3 == 0;
          inverse == 0;
          fence == 1;
        })
      env.gen.draw_failed("fenced probe");
    probe.push_back(env.gen.finish());
    env.sw.wait_idle();
    env.sw.run_jobs(probe);
    fenced_delay = probe[0].first_ar_cycle - env.sw.kick_cycle;
    $display("fence: first input read %0d cycles after the kick, %0d when fenced", plain_delay,
             fenced_delay);
    fail_if(
        fenced_delay > plain_delay + 4, $sformatf(
        "fenced job on an idle engine waited %0d cycles, unfenced %0d", fenced_delay, plain_delay));
  endtask
endclass
