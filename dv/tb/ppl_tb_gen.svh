class ppl_tb_stride_draw;
  rand bit [15:0] value;

  constraint c_classes {
    value dist {
      1 := 1,
      [2 : 4] :/ 1,
      [5 : 65535] :/ 1
    };
  }
  // soft for the solver path, as in the job item
  constraint c_direct_solve {soft value != 0;}
endclass

class ppl_tb_gen;
  ppl_tb_mem mem;
  ppl_tb_alloc alloc;
  ppl_tb_job_item item;
  ppl_tb_stride_draw stride_draw;
  real sigma = 5792.6;
  real sigma_low = 90.5;
  int unsigned tone_bin = 1;
  bit tone_inverse;
  bit ignored_bits = 1;
  int unsigned precoding_pct = 50;
  ppl_tb_size_q ofdm_sizes;
  ppl_tb_size_q precoding_sizes;

  function new(longint unsigned seed, ppl_tb_mem mem, ppl_tb_alloc alloc);
    this.mem = mem;
    this.alloc = alloc;
    item = new();
    item.alloc = alloc;
    item.srandom(int'(seed));
    stride_draw = new();
    stride_draw.srandom(int'(seed >> 32) ^ 32'h5A5A_0F0F);
    ofdm_sizes = ppl_tb_sizes::list(0);
    precoding_sizes = ppl_tb_sizes::list(1);
  endfunction

  // every draw starts from the item's defaults and the generator's knobs
  function void start(string stimulus, longint unsigned room = 0);
    item.defaults();
    item.room = room;
    item.stimulus = stimulus;
    item.sigma = sigma;
    item.sigma_low = sigma_low;
    item.tone_bin = tone_bin;
    item.tone_inverse = tone_inverse;
    item.precoding_pct = precoding_pct;
    item.small_pct = 25;
    item.full_pct = 25;
    item.noise.rand_mode(ignored_bits);
    if (!ignored_bits) item.noise = 0;
  endfunction

  function void draw_failed(string what);
    ppl_tb_log::error($sformatf("randomize() found no %s", what));
    $fatal(1, "randomize() found no %s", what);
  endfunction

  // the item's buffers go to memory, with noise between strided input samples
  function ppl_tb_job finish();
    ppl_tb_job job = new();
    job.desc = item.desc;
    job.stimulus = item.stimulus;
    write_input(job, item.payload);
    prepare_output(job);
    return job;
  endfunction

  function void write_input(ppl_tb_job job, ppl_sample_t payload[$]);
    longint unsigned stride = job.desc.src_stride;
    if (stride > 1 && stride <= 4) begin
      for (longint unsigned addr = job.src_low(); addr < job.src_end(); addr += 4)
      mem.write_word(addr, $urandom);
    end else if (stride > 4) begin
      foreach (payload[n])
      for (int w = 0; w < 4; w++)
      mem.write_word((job.src_sample_addr(n) & ~longint'(15)) + 4 * w, $urandom);
    end
    foreach (payload[n]) mem.write_word(job.src_sample_addr(n), payload[n]);
  endfunction

  // the size limit removes the bands that cannot meet it, so no dist value is ruled out
  function void limit_size(longint unsigned limit);
    if (limit < 4096) item.full_pct = 0;
    if (limit < 128) item.precoding_pct = 100;
    if (limit < 60) item.small_pct = 100;
    if (limit < 12) $fatal(1, "no legal size up to %0d points", limit);
  endfunction

  function ppl_tb_job legal(int unsigned p2, bit inverse, string stimulus = "gauss",
                            longint unsigned room = 0);
    return legal_size(ppl_tb_sizes::make(p2), inverse, stimulus, room);
  endfunction

  function ppl_tb_job legal_size(ppl_tb_size_t size, bit inverse, string stimulus = "gauss",
                                 longint unsigned room = 0, int unsigned src_stride = 1,
                                 int unsigned dst_stride = 1);
    bit direction = inverse;
    int unsigned input_stride = src_stride;
    int unsigned output_stride = dst_stride;
    start(stimulus, room);
    item.c_size_weight.constraint_mode(0);
    if (src_stride != 1 || dst_stride != 1) item.vary_strides();
    if (!item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          inverse == direction;
          src_stride == input_stride;
          dst_stride == output_stride;
        })
      draw_failed($sformatf("legal job of %s", ppl_tb_sizes::name(size)));
    return finish();
  endfunction

  function ppl_tb_job strided(ppl_tb_size_t size, bit inverse, string stimulus = "gauss");
    bit direction = inverse;
    start(stimulus);
    item.c_size_weight.constraint_mode(0);
    item.vary_strides();
    item.c_stride_weight.constraint_mode(1);
    if (!item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          inverse == direction;
        })
      draw_failed("strided job");
    return finish();
  endfunction

  function int unsigned random_stride();
    if (!stride_draw.randomize()) draw_failed("stride");
    return stride_draw.value;
  endfunction

  // Output samples start as DEAD_BEEF. Words that share a beat with a sample, or sit right
  // after one, become guards that no write may touch.
  function void prepare_output(ppl_tb_job job);
    longint unsigned pitch = 4 * longint'(job.desc.dst_stride);
    longint unsigned top = longint'(1) << AddrWidth;
    longint unsigned candidates[$];
    job.guards.delete();
    if (job.desc.dst_stride == 0 || job.dst_end() > top) return;
    for (int unsigned k = 0; k < job.span_size(); k++) begin
      longint unsigned addr = job.dst_sample_addr(k);
      mem.write_word(addr, 32'hDEAD_BEEF);
      mem.forget_offers(addr, 1);
      if (pitch == 4) continue;
      for (int w = 0; w < 4; w++) candidates.push_back((addr & ~longint'(15)) + 4 * w);
      candidates.push_back(addr + 4);
    end
    if (job.dst_low() >= 4) candidates.push_back(job.dst_low() - 4);
    if (job.dst_high() < top) candidates.push_back(job.dst_high());
    foreach (candidates[c]) begin
      longint unsigned addr = candidates[c];
      bit sample = addr >= job.dst_low() && addr < job.dst_high() &&
          (addr - job.dst_low()) % pitch == 0;
      if (sample || job.guards.exists(addr)) continue;
      job.guards[addr] = 32'h6A4D_0000 | 32'((addr >> 2) & 'hFFFF);
      mem.write_word(addr, job.guards[addr]);
      mem.forget_offers(addr, 1);
    end
  endfunction

  // a legal size of either class, no larger than the limit
  function ppl_tb_size_t random_size(longint unsigned limit = MaxN);
    start("zero");
    item.build = 0;
    limit_size(limit);
    if (!item.randomize() with {`PPL_TB_POINTS <= limit;}) draw_failed("size");
    return item.exponents();
  endfunction

  function ppl_tb_size_t random_precoding_size();
    start("zero");
    item.build = 0;
    item.precoding_pct = 100;
    if (!item.randomize()) draw_failed("precoding size");
    return item.exponents();
  endfunction

  function void shuffle(ref ppl_tb_job jobs[$]);
    for (int unsigned k = jobs.size(); k > 1; k--) begin
      int unsigned pick = $urandom_range(k - 1);
      ppl_tb_job   held = jobs[k-1];
      jobs[k-1]  = jobs[pick];
      jobs[pick] = held;
    end
  endfunction

  function ppl_tb_job random_legal(string stimulus = "gauss");
    start(stimulus);
    if (!item.randomize()) draw_failed("legal job");
    return finish();
  endfunction

  function ppl_tb_job banded(ppl_tb_band_e wanted, string stimulus = "gauss");
    start(stimulus);
    item.c_size_weight.constraint_mode(0);
    if (!item.randomize() with {band == wanted;}) draw_failed("job in a size band");
    return finish();
  endfunction

  function ppl_tb_job small_legal(string stimulus = "gauss");
    start(stimulus);
    limit_size(512);
    if (!item.randomize() with {`PPL_TB_POINTS <= 512;}) draw_failed("small legal job");
    return finish();
  endfunction

  // payload of the job's present size and stride, drawn by the item's stimulus rules
  function void fill(ppl_tb_job job, string stimulus);
    ppl_sample_t payload[$];
    start(stimulus);
    job.stimulus = stimulus;
    for (int unsigned n = 0; n < job.span_size(); n++)
    payload.push_back(item.sample(stimulus, n, job.span_size()));
    write_input(job, payload);
  endfunction

  function void resize(ppl_tb_job job, ppl_tb_size_t size);
    job.desc.p2 = size.p2;
    job.desc.p3 = size.p3;
    job.desc.p5 = size.p5;
  endfunction

  // a legal fixed schedule for the job's size
  function void fixed_schedule(ppl_tb_job job);
    start("zero");
    item.build = 0;
    item.c_size_weight.constraint_mode(0);
    item.c_dynamic.constraint_mode(0);
    if (!item.randomize() with {
          p2 == job.desc.p2;
          p3 == job.desc.p3;
          p5 == job.desc.p5;
          mode == ModeFixed;
        })
      draw_failed("fixed schedule");
    job.desc.mode = ModeFixed;
    job.desc.schedule = {item.out_shift, item.pass_shift};
    job.desc.schedule_reserved = 0;
  endfunction

  // A descriptor that fails a check, or one with a mode, stride or fence that runs. Sizes
  // are 128 to 512 points unless the kind names a size or a precoding job.
  function ppl_tb_job rejected(string kind);
    bit ok;
    start("uniform", 8 * MaxN);
    item.allow_rejection();
    item.c_size_weight.constraint_mode(0);
    item.c_dynamic.constraint_mode(0);
    item.c_unfenced.constraint_mode(0);
    if (kind inside {"stride_two", "dst_stride_two", "precoding_stride_two", "stride_high_src",
                     "stride_high_dst"})
      item.vary_strides();
    if (kind inside {"high_src", "high_dst", "precoding_high_src", "precoding_high_dst",
                     "stride_high_src", "stride_high_dst"})
      item.c_heap.constraint_mode(0);
    if (kind inside {"size_and_mode", "mode_and_stride", "schedule_and_stride",
                     "stride_and_address"})
      item.c_single.constraint_mode(0);

    case (kind)
      "size_small":
      ok = item.randomize() with {
        first == CheckSize;
        p2 <= 6;
        p3 == 0;
        p5 == 0;
      };
      "size_large":
      ok = item.randomize() with {
        first == CheckSize;
        p2 >= 13;
        p3 == 0;
        p5 == 0;
      };
      "size_p5":
      ok = item.randomize() with {
        first == CheckSize;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 != 0;
      };
      "size_p2_low":
      ok = item.randomize() with {
        first == CheckSize;
        p2 <= 1;
        p3 inside {[1 : 3]};
        p5 == 0;
      };
      "size_too_big":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 6;
        p3 == 4;
        p5 == 0;
      };
      "size_p2_six":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 6;
        p3 == 0;
        p5 == 0;
      };
      "size_p2_zero":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 0;
        p3 inside {[1 : 5]};
        p5 <= 2;
      };
      "size_p2_one":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 1;
        p3 inside {[1 : 5]};
        p5 <= 2;
      };
      "size_20":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 2;
        p3 == 0;
        p5 == 1;
      };
      "size_640":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 7;
        p3 == 0;
        p5 == 1;
      };
      "size_6480":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 4;
        p3 == 4;
        p5 == 1;
      };
      "size_3888":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 4;
        p3 == 5;
        p5 == 0;
      };
      "size_3456":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 7;
        p3 == 3;
        p5 == 0;
      };
      "size_3600":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 4;
        p3 == 2;
        p5 == 2;
      };
      "size_p2_13":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 13;
        p3 == 0;
        p5 == 0;
      };
      "size_p2_12_p3":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 12;
        p3 == 1;
        p5 == 0;
      };
      "mode":
      ok = item.randomize() with {
        first == CheckMode;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
      };
      "schedule_reserved":
      ok = item.randomize() with {
        first == CheckSchedule;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        schedule_reserved != 0;
        (pass_shift >> (3 * `PPL_TB_PASSES)) == 0;
      };
      "schedule_field":
      ok = item.randomize() with {
        first == CheckSchedule;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        schedule_reserved == 0;
      };
      "stride_src":
      ok = item.randomize() with {
        first == CheckStride;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride == 0;
        dst_stride == 1;
      };
      "stride_dst":
      ok = item.randomize() with {
        first == CheckStride;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride == 1;
        dst_stride == 0;
      };
      "misaligned_src":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place == PlaceMisaligned;
        dst_place < PlaceMisaligned;
      };
      "misaligned_dst":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place < PlaceMisaligned;
        dst_place == PlaceMisaligned;
      };
      "high_src":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place == PlaceBeyond;
        dst_place inside {PlaceHeap, PlacePageEnd};
      };
      "high_dst":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place inside {PlaceHeap, PlacePageEnd};
        dst_place == PlaceBeyond;
      };
      "wild_src":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place == PlaceWild;
        dst_place < PlaceMisaligned;
      };
      "wild_dst":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_place < PlaceMisaligned;
        dst_place == PlaceWild;
      };
      "stride_high_src":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride >= 5;
        dst_stride == 1;
        src_place == PlaceBeyond;
        dst_place inside {PlaceHeap, PlacePageEnd};
      };
      "stride_high_dst":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride == 1;
        dst_stride == 65535;
        src_place inside {PlaceHeap, PlacePageEnd};
        dst_place == PlaceBeyond;
      };
      "precoding_stride_zero":
      ok = item.randomize() with {
        first == CheckStride;
        p3 != 0;
      };
      "precoding_misaligned":
      ok = item.randomize() with {
        first == CheckAddress;
        p3 != 0;
        src_place < PlaceMisaligned;
        dst_place == PlaceMisaligned;
      };
      "precoding_schedule_reserved":
      ok = item.randomize() with {
        first == CheckSchedule;
        p3 != 0;
        schedule_reserved != 0;
        (pass_shift >> (3 * `PPL_TB_PASSES)) == 0;
      };
      "precoding_schedule_field":
      ok = item.randomize() with {
        first == CheckSchedule;
        p3 != 0;
        schedule_reserved == 0;
      };
      "precoding_high_src":
      ok = item.randomize() with {
        first == CheckAddress;
        p3 != 0;
        src_place == PlaceBeyond;
        dst_place inside {PlaceHeap, PlacePageEnd};
      };
      "precoding_high_dst":
      ok = item.randomize() with {
        first == CheckAddress;
        p3 != 0;
        src_place inside {PlaceHeap, PlacePageEnd};
        dst_place == PlaceBeyond;
      };
      "precoding_fixed":
      ok = item.randomize() with {
        first == CheckNone;
        p3 != 0;
        mode == ModeFixed;
      };
      "precoding_unscaled":
      ok = item.randomize() with {
        first == CheckNone;
        p3 != 0;
        mode == ModeUnscaled;
      };
      "precoding_stride_two":
      ok = item.randomize() with {
        first == CheckNone;
        p3 != 0;
        src_stride == 2;
        dst_stride == 1;
      };
      "precoding_fence":
      ok = item.randomize() with {
        first == CheckNone;
        p3 != 0;
        fence == 1;
      };
      // 2,916 points take seven passes, so field 6 is still a pass of the job
      "precoding_schedule_last":
      ok = item.randomize() with {
        first == CheckNone;
        p2 == 2;
        p3 == 6;
        p5 == 0;
        mode == ModeFixed;
        pass_shift[20:18] != 0;
      };
      "fixed":
      ok = item.randomize() with {
        first == CheckNone;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        mode == ModeFixed;
      };
      "unscaled":
      ok = item.randomize() with {
        first == CheckNone;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        mode == ModeUnscaled;
      };
      "stride_two":
      ok = item.randomize() with {
        first == CheckNone;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride == 2;
        dst_stride == 1;
      };
      "dst_stride_two":
      ok = item.randomize() with {
        first == CheckNone;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        src_stride == 1;
        dst_stride == 2;
      };
      "fence":
      ok = item.randomize() with {
        first == CheckNone;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        fence == 1;
      };
      "size_and_mode":
      ok = item.randomize() with {
        first == CheckSize;
        p2 == 13;
        p3 == 0;
        p5 == 0;
        later == 4'b0001;
      };
      "mode_and_stride":
      ok = item.randomize() with {
        first == CheckMode;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        later == 4'b0100;
        src_stride == 0;
      };
      "schedule_and_stride":
      ok = item.randomize() with {
        first == CheckSchedule;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        later == 4'b0100;
        schedule_reserved != 0;
        dst_stride == 0;
      };
      "stride_and_address":
      ok = item.randomize() with {
        first == CheckStride;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        later == 4'b1000;
        src_stride == 0;
        dst_place == PlaceMisaligned;
      };
      "address_and_fence":
      ok = item.randomize() with {
        first == CheckAddress;
        p2 inside {[7 : 9]};
        p3 == 0;
        p5 == 0;
        fence == 1;
        src_place == PlaceMisaligned;
        dst_place < PlaceMisaligned;
      };
      "precoding_and_stride":
      ok = item.randomize() with {
        first == CheckStride;
        p2 == 2;
        p3 == 1;
        p5 == 0;
        dst_stride == 0;
      };
      default: $fatal(1, "unknown rejection %s", kind);
    endcase
    if (!ok) draw_failed($sformatf("descriptor of kind %s", kind));
    item.stimulus = kind;
    return finish();
  endfunction

  // any descriptor that fails a check, on unit strides in heap memory
  function ppl_tb_job random_rejected(string stimulus = "uniform");
    start(stimulus, 8 * MaxN);
    item.allow_rejection();
    item.c_dynamic.constraint_mode(0);
    item.c_size_weight.constraint_mode(0);
    if (!item.randomize() with {first != CheckNone;}) draw_failed("rejected descriptor");
    return finish();
  endfunction

  // a legal job whose input or output ends on the last byte below 2^40
  function ppl_tb_job legal_at_top(bit output_side, ppl_tb_size_t size = ppl_tb_sizes::make(7),
                                   int unsigned stride = 1);
    start("gauss");
    item.c_size_weight.constraint_mode(0);
    if (stride != 1) item.vary_strides();
    item.c_heap.constraint_mode(0);
    item.c_place_weight.constraint_mode(0);
    if (!item.randomize() with {
          p2 == size.p2;
          p3 == size.p3;
          p5 == size.p5;
          (output_side ? dst_stride : src_stride) == stride;
          (output_side ? src_stride : dst_stride) == 1;
          (output_side ? dst_place : src_place) == PlaceTop;
          (output_side ? src_place : dst_place) inside {PlaceHeap, PlacePageEnd};
        })
      draw_failed("job at the top of the address space");
    item.stimulus = output_side ? "output at top" : "input at top";
    return finish();
  endfunction
endclass
