// two outputs in one buffer whose samples interleave without a shared word
typedef struct {
  ppl_tb_size_t low_size;
  ppl_tb_size_t high_size;
  int unsigned low_stride;
  int unsigned high_stride;
  longint unsigned offset;
  bit high_first;
} ppl_interleave_shape_t;

class ppl_test_interleaved_outputs extends ppl_tb_test;
  int unsigned interleaved_batches;
  int unsigned pairs_run;

  function new(ppl_tb_env env);
    super.new("interleaved_outputs", env);
  endfunction

  function longint unsigned span_of(ppl_tb_size_t size, int unsigned stride);
    return 4 * longint'(ppl_tb_sizes::points(size) - 1) * stride + 4;
  endfunction

  // The higher output starts where the lower one is still writing. At stride 3 it starts on
  // a 256-byte boundary that is not a multiple of 12 bytes away, and both outputs run past
  // the next boundary, so their bursts there are the same. From stride 5 it starts in the
  // beat that holds the lower output's sample 1, and a higher stride of twice the lower one
  // keeps the words apart too.
  function ppl_interleave_shape_t plan(int unsigned kind, bit high_first);
    ppl_interleave_shape_t shape;
    shape.high_first = high_first;
    if (kind == 0) begin
      shape.low_stride = 3;
      shape.high_stride = 3;
      shape.offset = 256 * longint'(env.rng.range(1, 2));
      shape.low_size = size_spanning(3, shape.offset + 512, 1024);
    end else begin
      do begin
        shape.low_stride = env.rng.range(5, 23);
      end while (shape.low_stride % 4 == 0);
      shape.high_stride = (kind == 1) ? shape.low_stride : 2 * shape.low_stride;
      shape.offset = 16 * longint'(shape.low_stride / 4);
      shape.low_size = env.gen.random_size(512);
    end
    do begin
      shape.high_size = (kind == 0) ? size_spanning(3, 512, 1024) : env.gen.random_size(512);
    end while (shape.high_size == shape.low_size);
    return shape;
  endfunction

  // a legal size whose output at the stride spans at least the given bytes
  function ppl_tb_size_t size_spanning(int unsigned stride, longint unsigned bytes,
                                       longint unsigned limit);
    ppl_tb_size_t size;
    do begin
      size = env.gen.random_size(limit);
    end while (span_of(
        size, stride
    ) < bytes);
    return size;
  endfunction

  function ppl_tb_job output_job(ppl_tb_size_t size, int unsigned stride);
    return env.gen.legal_size(size, env.rng.chance(50), "gauss", 0,
                              stride_of_class(env.rng.range(0, 2)), stride);
  endfunction

  function int unsigned stride_of_class(int unsigned stride_class);
    case (stride_class)
      0: return 1;
      1: return env.rng.range(2, 4);
      default: return env.rng.range(5, 40);
    endcase
  endfunction

  // both outputs go to a fresh buffer, posted lower first unless the shape says otherwise
  function void make_pair(ppl_interleave_shape_t shape, ref ppl_tb_job jobs[$]);
    ppl_tb_job low = output_job(shape.low_size, shape.low_stride);
    ppl_tb_job high = output_job(shape.high_size, shape.high_stride);
    longint unsigned low_span = span_of(shape.low_size, shape.low_stride);
    longint unsigned high_span = shape.offset + span_of(shape.high_size, shape.high_stride);
    longint unsigned base = env.alloc.take((low_span > high_span) ? low_span : high_span, 0);
    low.desc.dst_addr = base;
    high.desc.dst_addr = base + shape.offset;
    low.stimulus = $sformatf("output below one at +0x%0h", shape.offset);
    high.stimulus = $sformatf("output at +0x%0h over stride %0d", shape.offset, shape.low_stride);
    if (shape.high_first) begin
      jobs.push_back(high);
      jobs.push_back(low);
    end else begin
      jobs.push_back(low);
      jobs.push_back(high);
    end
    pairs_run++;
  endfunction

  task run_batch(int unsigned batch);
    ppl_tb_job jobs[$];
    int unsigned seen_before = env.sb.interleaved_writes;
    ppl_interleave_shape_t shapes[2];
    string order;

    shapes[0] = plan(batch % 3, 0);
    shapes[1] = plan((batch + 1 + env.rng.range(0, 1)) % 3, env.rng.chance(50));
    foreach (shapes[s]) make_pair(shapes[s], jobs);

    // Guard words of a job can be samples of a later job, which may write them only after
    // the earlier record is checked, so the earlier job lays out its output last.
    for (int k = jobs.size() - 1; k >= 0; k--) env.gen.prepare_output(jobs[k]);

    env.sw.run_jobs(jobs);
    expect_success(jobs);
    if (env.sb.interleaved_writes != seen_before) interleaved_batches++;
    if (shapes[1].high_first) order = "higher first";
    else order = "lower first";
    $display(
        "interleaved_outputs: batch %0d, strides %0d/%0d at +0x%0h and %0d/%0d at +0x%0h (%s), %0d AWs with two jobs",
        batch, shapes[0].low_stride, shapes[0].high_stride, shapes[0].offset, shapes[1].low_stride,
        shapes[1].high_stride, shapes[1].offset, order, env.sb.interleaved_writes - seen_before);
  endtask

  task body();
    env.setup_rings(5, 5);
    env.sw.enable();
    for (int unsigned batch = 0; batch < 6; batch++) run_batch(batch);
    for (int unsigned batch = 6; batch < 12; batch++) begin
      env.mem.set_random(env.rng);
      run_batch(batch);
    end

    // each batch has a pair posted lower first, whose outputs meet in order
    fail_if(interleaved_batches < 12, $sformatf(
            "only %0d of 12 batches had an AW that two jobs could take", interleaved_batches));
    fail_if(env.sb.write_readings_dropped != 0, $sformatf(
            "%0d output readings dropped", env.sb.write_readings_dropped));
    $display(
        "interleaved_outputs: %0d pairs, %0d AWs with two jobs, at most %0d readings, %0d samples checked",
        pairs_run, env.sb.interleaved_writes, env.sb.most_write_readings, env.sb.samples_checked);
  endtask
endclass
