// one reader of a shared input buffer
typedef struct {
  ppl_tb_size_t size;
  bit inverse;
  int unsigned stride;
  longint unsigned offset;
} ppl_overlap_shape_t;

class ppl_test_overlap_inputs extends ppl_tb_test;
  int unsigned shared_rounds;
  int unsigned twin_rounds;

  function new(ppl_tb_env env);
    super.new("overlap_inputs", env);
  endfunction

  function int unsigned stride_of_class(int unsigned stride_class);
    case (stride_class)
      0: return 1;
      1: return env.rng.range(2, 4);
      default: return env.rng.range(5, 40);
    endcase
  endfunction

  // From stride 5 every sample is a burst, and loads that share a start leave many
  // readings open, so those sizes stay small.
  function ppl_tb_size_t size_for(int unsigned stride);
    return env.gen.random_size((stride >= 5) ? 1024 : MaxN);
  endfunction

  function longint unsigned span_of(ppl_overlap_shape_t shape);
    return shape.offset + 4 * longint'(ppl_tb_sizes::points(shape.size) - 1) * shape.stride + 4;
  endfunction

  // A base job, a twin with the same input, and readers of another size, another stride
  // and a later start, all over one buffer.
  function void plan(int unsigned round, ref ppl_overlap_shape_t shapes[$]);
    ppl_overlap_shape_t base;
    ppl_overlap_shape_t shape;
    int unsigned other_class = (round + env.rng.range(1, 2)) % 3;

    base.stride = stride_of_class(round % 3);
    base.size = size_for(base.stride);
    base.inverse = env.rng.chance(50);
    base.offset = 0;
    shapes.push_back(base);

    shape = base;
    shape.inverse = env.rng.chance(50);
    shapes.push_back(shape);

    shape = base;
    shape.inverse = env.rng.chance(50);
    do shape.size = size_for(base.stride); while (shape.size == base.size);
    shapes.push_back(shape);

    shape.stride = stride_of_class(other_class);
    shape.size = size_for(shape.stride);
    shape.inverse = env.rng.chance(50);
    shapes.push_back(shape);

    shape = base;
    shape.inverse = env.rng.chance(50);
    shape.offset = 16 * longint'(env.rng.range(1, int'(span_of(base) / 32) + 1));
    if (env.rng.chance(50) && (((shape.offset >> 8) + 1) << 8) < span_of(base))
      shape.offset = ((shape.offset >> 8) + 1) << 8;
    shape.size = size_for(base.stride);
    shapes.push_back(shape);
  endfunction

  // every word of the buffer is a sample of some reader
  function longint unsigned shared_buffer(ppl_overlap_shape_t shapes[$]);
    longint unsigned bytes = 0;
    longint unsigned base;
    foreach (shapes[s]) if (span_of(shapes[s]) > bytes) bytes = span_of(shapes[s]);
    base = env.alloc.take(bytes + 64, 16 * longint'(env.rng.range(0, 255)));
    for (longint unsigned addr = base; addr < base + bytes; addr += 4) begin
      ppl_sample_t value;
      value.i = 16'(ppl_tb_gauss(env.gen.sigma));
      value.q = 16'(ppl_tb_gauss(env.gen.sigma));
      env.mem.write_word(addr, value);
    end
    return base;
  endfunction

  function ppl_tb_job reader(ppl_overlap_shape_t shape, longint unsigned base);
    int unsigned output_stride = stride_of_class(env.rng.range(0, 2));
    ppl_tb_job job = env.gen.legal_size(
        shape.size, shape.inverse, "gauss", 0, shape.stride, output_stride
    );
    job.desc.src_addr = base + shape.offset;
    job.stimulus = $sformatf("shared input at +0x%0h", shape.offset);
    return job;
  endfunction

  // The R error lands on whichever job reads the chosen beat first, and only the record
  // shows which one the engine charged.
  function void expect_one_load_error(ppl_tb_job jobs[$], ppl_tb_fault fault);
    ppl_tb_job rest[$];
    int unsigned failed = 0;
    foreach (jobs[j]) begin
      if (jobs[j].final_error() != ErrLoad) begin
        rest.push_back(jobs[j]);
        continue;
      end
      failed++;
      $display("overlap_inputs: R error at 0x%010h, aimed at %s, charged to %s", fault.low,
               fault.job.describe(), jobs[j].describe());
    end
    fail_if(fault.fired != 1, "load fault never fired");
    fail_if(failed != 1, $sformatf("%0d jobs ended with LOAD after one R error", failed));
    expect_success(rest);
  endfunction

  task run_round(int unsigned round, bit read_error = 0);
    ppl_overlap_shape_t shapes[$];
    ppl_tb_job jobs[$];
    ppl_tb_fault fault;
    longint unsigned base;
    int unsigned shared_before = env.sb.shared_reads;
    int unsigned twins_before = env.sb.twin_reads;

    plan(round, shapes);
    base = shared_buffer(shapes);
    foreach (shapes[s]) jobs.push_back(reader(shapes[s], base));

    // the twin runs in another mode now and then
    if (env.rng.chance(30)) env.gen.fixed_schedule(jobs[1]);
    env.gen.shuffle(jobs);
    if (read_error) begin
      fault = env.fault_on(jobs[env.rng.range(0, jobs.size()-1)]);
      if (!fault.randomize() with {target == FaultLoad;})
        ppl_tb_log::error("randomize() found no load fault");
      env.mem.add_fault(fault);
    end

    env.sw.run_jobs(jobs);
    if (read_error) expect_one_load_error(jobs, fault);
    else expect_success(jobs);
    if (env.sb.shared_reads != shared_before) shared_rounds++;
    if (env.sb.twin_reads != twins_before) twin_rounds++;
    $display(
        "overlap_inputs: round %0d, %0d jobs over 0x%010h, strides %0d/%0d, %0d shared bursts, %0d with a twin",
        round, jobs.size(), base, shapes[0].stride, shapes[3].stride,
        env.sb.shared_reads - shared_before, env.sb.twin_reads - twins_before);
  endtask

  task body();
    env.setup_rings(5, 5);
    env.sw.enable();
    for (int unsigned round = 0; round < 6; round++) run_round(round);

    // then on a busy bus, twice with an R error in a shared buffer
    for (int unsigned round = 6; round < 12; round++) begin
      env.mem.set_random(env.rng);
      run_round(round, round % 4 == 3);
    end

    // A load can start before the other descriptors of its fetch burst have arrived, and
    // then no other job can take its first bursts, so not every round shares one.
    fail_if(
        shared_rounds < 6, $sformatf(
        "only %0d of 12 rounds had a load burst that more than one job could take", shared_rounds));
    fail_if(twin_rounds == 0, "the two jobs with one input never had the same load left");
    fail_if(env.sb.first_writes_checked == 0, "no first output AW was checked against the loads");
    $display(
        "overlap_inputs: %0d shared load bursts in %0d rounds, %0d with a twin in %0d rounds, at most %0d readings, %0d dropped, %0d first output AWs checked",
        env.sb.shared_reads, shared_rounds, env.sb.twin_reads, twin_rounds, env.sb.most_readings,
        env.sb.readings_dropped, env.sb.first_writes_checked);
  endtask
endclass
