class ppl_tb_alloc;
  longint unsigned next;

  function new(longint unsigned base);
    next = base;
  endfunction

  // 16-byte aligned block at a random offset inside a 256-byte window
  function longint unsigned take(longint unsigned bytes, int unsigned offset);
    longint unsigned addr = next + 16 * longint'(offset % 16);
    next = ((addr + bytes + 64 + 255) >> 8) << 8;
    return addr;
  endfunction
endclass

class ppl_tb_gen;
  ppl_tb_rand rng;
  ppl_tb_mem mem;
  ppl_tb_alloc alloc;
  real sigma = 5792.6;
  real sigma_low = 90.5;
  int unsigned tone_bin = 1;
  bit tone_inverse;
  bit ignored_bits = 1;
  int unsigned precoding_pct = 50;
  ppl_tb_size_q ofdm_sizes;
  ppl_tb_size_q precoding_sizes;

  function new(ppl_tb_rand rng, ppl_tb_mem mem, ppl_tb_alloc alloc);
    this.rng = rng;
    this.mem = mem;
    this.alloc = alloc;
    ofdm_sizes = ppl_tb_sizes::list(0);
    precoding_sizes = ppl_tb_sizes::list(1);
  endfunction

  function ppl_tb_job legal(int unsigned p2, bit inverse, string stimulus = "gauss",
                            longint unsigned room = 0);
    return legal_size(ppl_tb_sizes::make(p2), inverse, stimulus, room);
  endfunction

  function ppl_tb_job legal_size(ppl_tb_size_t size, bit inverse, string stimulus = "gauss",
                                 longint unsigned room = 0, int unsigned src_stride = 1,
                                 int unsigned dst_stride = 1);
    ppl_tb_job job = new();
    int unsigned points = int'(ppl_tb_sizes::points(size));
    longint unsigned src_room = 4 * longint'(points) * src_stride + 64;
    longint unsigned dst_room = 4 * longint'(points) * dst_stride + 64;
    if (room == 0) room = 8 * points;
    if (src_room < room) src_room = room;
    if (dst_room < room) dst_room = room;
    job.desc = '0;
    job.desc.p2 = size.p2;
    job.desc.p3 = size.p3;
    job.desc.p5 = size.p5;
    job.desc.inverse = inverse;
    job.desc.mode = ModeDynamic;
    job.desc.tag = 16'(rng.next());
    job.desc.src_stride = 16'(src_stride);
    job.desc.dst_stride = 16'(dst_stride);
    job.desc.src_addr = alloc.take(src_room, rng.range(0, 15));
    job.desc.dst_addr = alloc.take(dst_room, rng.range(0, 15));

    // bits the engine must ignore in dynamic mode
    if (ignored_bits && rng.chance(50)) begin
      job.desc.reserved_lo = 1'(rng.next());
      job.desc.reserved_hi = 2'(rng.next());
      job.desc.schedule = 28'(rng.next());
      job.desc.schedule_reserved = 4'(rng.next());
      job.desc.reserved = 32'(rng.next());
    end
    fill(job, stimulus);
    prepare_output(job);
    return job;
  endfunction

  // a legal job at random strides, with every stride class about equally likely
  function ppl_tb_job strided(ppl_tb_size_t size, bit inverse, string stimulus = "gauss");
    return legal_size(size, inverse, stimulus, 0, random_stride(), random_stride());
  endfunction

  function int unsigned random_stride();
    case (rng.range(
        0, 4
    ))
      0: return 1;
      1: return rng.range(2, 4);
      2: return rng.range(5, 40);
      3: return rng.range(41, 4096);
      default: return rng.range(60000, 65535);
    endcase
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
    bit precoding = rng.chance(precoding_pct);
    ppl_tb_size_q sizes = precoding ? precoding_sizes : ofdm_sizes;
    int unsigned count = 0;
    while (count < sizes.size() && ppl_tb_sizes::points(sizes[count]) <= limit) count++;
    if (count == 0) $fatal(1, "no legal size up to %0d points", limit);
    return sizes[rng.range(0, count-1)];
  endfunction

  function ppl_tb_size_t random_precoding_size();
    return precoding_sizes[rng.range(0, precoding_sizes.size()-1)];
  endfunction

  // Fisher-Yates on the generator's own stream, so the order follows +SEED
  function void shuffle(ref ppl_tb_job jobs[$]);
    for (int unsigned k = jobs.size(); k > 1; k--) begin
      int unsigned pick = rng.range(0, k - 1);
      ppl_tb_job   held = jobs[k-1];
      jobs[k-1]  = jobs[pick];
      jobs[pick] = held;
    end
  endfunction

  function ppl_tb_job random_legal(string stimulus = "gauss");
    ppl_tb_size_t size = random_size();
    bit inverse = rng.chance(50);
    return legal_size(size, inverse, stimulus);
  endfunction

  function ppl_tb_job small_legal(string stimulus = "gauss");
    ppl_tb_size_t size = random_size(512);
    bit inverse = rng.chance(50);
    return legal_size(size, inverse, stimulus);
  endfunction

  function ppl_sample_t stimulus_sample(string stimulus, int unsigned n, int unsigned size);
    ppl_sample_t sample = '0;
    case (stimulus)
      "gauss": begin
        sample.i = 16'(rng.gauss(sigma));
        sample.q = 16'(rng.gauss(sigma));
      end
      "gauss_low": begin
        sample.i = 16'(rng.gauss(sigma_low));
        sample.q = 16'(rng.gauss(sigma_low));
      end
      "uniform": sample = 32'(rng.next());
      "dc": begin
        sample.i = 16'sd32767;
        sample.q = 16'sd32767;
      end
      "dc_negative": begin
        sample.i = -16'sd32768;
        sample.q = -16'sd32768;
      end
      "alternate": begin
        sample.i = n[0] ? -16'sd32768 : 16'sd32767;
        sample.q = n[0] ? 16'sd32767 : -16'sd32768;
      end
      "impulse_last":
      if (n == size - 1) begin
        sample.i = 16'sd32767;
        sample.q = -16'sd32768;
      end
      "conjugate_pair": if (n == 0 || n == 64) sample.q = 16'sd16384;
      "conjugate_single": if (n == 0) sample.q = 16'sd16384;
      "zero": sample = '0;
      "q_min": begin
        sample.i = n[0] ? -16'sd32768 : 16'sd32767;
        sample.q = -16'sd32768;
      end
      "tone_max", "tone_sign": begin
        real angle = 2.0 * 3.14159265358979323846 * real'((longint'(n) * tone_bin) % size) /
            real'(size);
        real re = $cos(angle);
        real im = tone_inverse ? -$sin(angle) : $sin(angle);
        if (stimulus == "tone_sign") begin
          sample.i = (re >= 0.0) ? 16'sd32767 : -16'sd32768;
          sample.q = (im >= 0.0) ? 16'sd32767 : -16'sd32768;
        end else begin
          sample.i = 16'($rtoi(re * 32767.0 + ((re >= 0.0) ? 0.5 : -0.5)));
          sample.q = 16'($rtoi(im * 32767.0 + ((im >= 0.0) ? 0.5 : -0.5)));
        end
      end
      "pair_max": begin
        sample.i = (n % 2 == 0) ? 16'sd32767 : -16'sd32768;
        sample.q = (n % 3 == 0) ? 16'sd32767 : -16'sd32768;
      end
      default: $fatal(1, "unknown stimulus %s", stimulus);
    endcase
    return sample;
  endfunction

  // words between strided input samples hold noise the engine must not pick up
  function void fill(ppl_tb_job job, string stimulus);
    int unsigned size = job.span_size();
    longint unsigned stride = job.desc.src_stride;
    job.stimulus = stimulus;
    if (stride > 1 && stride <= 4) begin
      for (longint unsigned addr = job.src_low(); addr < job.src_end(); addr += 4)
      mem.write_word(addr, 32'(rng.next()));
    end else if (stride > 4) begin
      for (int unsigned n = 0; n < size; n++)
      for (int w = 0; w < 4; w++)
      mem.write_word((job.src_sample_addr(n) & ~longint'(15)) + 4 * w, 32'(rng.next()));
    end
    for (int unsigned n = 0; n < size; n++)
    mem.write_word(job.src_sample_addr(n), stimulus_sample(stimulus, n, size));
  endfunction

  function void resize(ppl_tb_job job, ppl_tb_size_t size);
    job.desc.p2 = size.p2;
    job.desc.p3 = size.p3;
    job.desc.p5 = size.p5;
  endfunction

  function void fixed_schedule(ppl_tb_job job);
    job.desc.mode = ModeFixed;
    job.desc.schedule_reserved = 0;
    job.desc.schedule = '0;
    for (int p = 0; p < job.num_passes(); p++) job.desc.schedule[3*p+:3] = 3'(rng.range(0, 7));
    job.desc.schedule[27:24] = 4'(rng.range(0, 15));
  endfunction

  // a descriptor that fails a check, or uses a mode, stride or fence on a small job
  function ppl_tb_job rejected(string kind);
    ppl_tb_job   job = legal(rng.range(7, 9), rng.chance(50), "uniform", 8 * MaxN);
    int unsigned passes;
    case (kind)
      "size_small": job.desc.p2 = 4'(rng.range(0, 6));
      "size_large": job.desc.p2 = 4'(rng.range(13, 15));
      "size_p5": job.desc.p5 = 2'(rng.range(1, 3));
      "size_p2_low": begin
        job.desc.p2 = 4'(rng.range(0, 1));
        job.desc.p3 = 3'(rng.range(1, 3));
      end
      "size_too_big": begin
        job.desc.p2 = 6;
        job.desc.p3 = 4;
      end
      "mode": job.desc.mode = ModeReserved;
      "schedule_reserved": begin
        job.desc.mode = ModeFixed;
        job.desc.schedule = '0;
        job.desc.schedule_reserved = 4'(rng.range(1, 15));
      end
      "schedule_field": begin
        job.desc.mode = ModeFixed;
        job.desc.schedule_reserved = 0;
        job.desc.schedule = '0;
        passes = job.num_passes();
        job.desc.schedule[3*rng.range(passes, 7)+:3] = 3'(rng.range(1, 7));
      end
      "stride_src": job.desc.src_stride = 0;
      "stride_dst": job.desc.dst_stride = 0;
      "misaligned_src": job.desc.src_addr += 4 * rng.range(1, 3);
      "misaligned_dst": job.desc.dst_addr += 4 * rng.range(1, 3);
      "high_src": job.desc.src_addr = (longint'(1) << AddrWidth) - 4 * job.full_size() + 16;
      "high_dst": job.desc.dst_addr = (longint'(1) << AddrWidth) - 4 * job.full_size() + 16;
      "wild_src": job.desc.src_addr[40+rng.range(0, 23)] = 1;
      "wild_dst": job.desc.dst_addr[40+rng.range(0, 23)] = 1;
      "size_p2_six": resize(job, ppl_tb_sizes::make(6));
      "size_p2_zero": resize(job, ppl_tb_sizes::make(0, rng.range(1, 5), rng.range(0, 2)));
      "size_20": resize(job, ppl_tb_sizes::make(2, 0, 1));
      "size_640": resize(job, ppl_tb_sizes::make(7, 0, 1));
      "size_6480": resize(job, ppl_tb_sizes::make(4, 4, 1));
      "size_3888": resize(job, ppl_tb_sizes::make(4, 5));
      "precoding_stride_zero": begin
        resize(job, random_precoding_size());
        if (rng.chance(50)) job.desc.src_stride = 0;
        else job.desc.dst_stride = 0;
      end
      "precoding_misaligned": begin
        resize(job, random_precoding_size());
        job.desc.dst_addr += 4 * rng.range(1, 3);
      end
      "precoding_schedule_reserved": begin
        resize(job, random_precoding_size());
        fixed_schedule(job);
        job.desc.schedule_reserved = 4'(rng.range(1, 15));
      end
      "stride_high_src": begin
        job.desc.src_stride = 16'(rng.range(5, 65535));
        job.desc.src_addr = (((longint'(1) << AddrWidth) - 4 * (job.full_size() - 1) *
                              job.desc.src_stride) | 15) + 1;
      end
      "stride_high_dst": begin
        job.desc.dst_stride = 65535;
        job.desc.dst_addr = (((longint'(1) << AddrWidth) - 4 * (job.full_size() - 1) * 65535) | 15) +
            1;
      end
      "size_p2_one": resize(job, ppl_tb_sizes::make(1, rng.range(1, 5), rng.range(0, 2)));
      "size_3456": resize(job, ppl_tb_sizes::make(7, 3));
      "size_3600": resize(job, ppl_tb_sizes::make(4, 2, 2));
      "size_p2_13": resize(job, ppl_tb_sizes::make(13));
      "size_p2_12_p3": resize(job, ppl_tb_sizes::make(12, 1));
      "precoding_fixed": begin
        resize(job, random_precoding_size());
        fixed_schedule(job);
      end
      "precoding_unscaled": begin
        resize(job, random_precoding_size());
        job.desc.mode = ModeUnscaled;
      end
      "precoding_stride_two": begin
        resize(job, random_precoding_size());
        job.desc.src_stride = 2;
      end
      "precoding_fence": begin
        resize(job, random_precoding_size());
        job.desc.fence = 1;
      end
      "precoding_schedule_field": begin
        resize(job, random_precoding_size());
        job.desc.mode = ModeFixed;
        job.desc.schedule_reserved = 0;
        job.desc.schedule = '0;
        passes = job.num_passes();
        job.desc.schedule[3*rng.range(passes, 7)+:3] = 3'(rng.range(1, 7));
      end
      // 2,916 points take seven passes, so field 6 is still a pass of the job
      "precoding_schedule_last": begin
        resize(job, ppl_tb_sizes::make(2, 6));
        fixed_schedule(job);
        job.desc.schedule[18+:3] = 3'(rng.range(1, 7));
      end
      "precoding_high_src": begin
        resize(job, random_precoding_size());
        job.desc.src_addr = (longint'(1) << AddrWidth) - 4 * job.full_size() + 16;
      end
      "precoding_high_dst": begin
        resize(job, random_precoding_size());
        job.desc.dst_addr = (longint'(1) << AddrWidth) - 4 * job.full_size() + 16;
      end
      "fixed": fixed_schedule(job);
      "unscaled": job.desc.mode = ModeUnscaled;
      "stride_two": job.desc.src_stride = 2;
      "dst_stride_two": job.desc.dst_stride = 2;
      "fence": job.desc.fence = 1;
      "size_and_mode": begin
        job.desc.p2   = 13;
        job.desc.mode = ModeReserved;
      end
      "mode_and_stride": begin
        job.desc.mode = ModeReserved;
        job.desc.src_stride = 0;
      end
      "schedule_and_stride": begin
        job.desc.mode = ModeFixed;
        job.desc.schedule = '0;
        job.desc.schedule_reserved = 1;
        job.desc.dst_stride = 0;
      end
      "stride_and_address": begin
        job.desc.src_stride = 0;
        job.desc.dst_addr += 8;
      end
      "address_and_fence": begin
        job.desc.fence = 1;
        job.desc.src_addr += 4;
      end
      "precoding_and_stride": begin
        job.desc.p2 = 2;
        job.desc.p3 = 1;
        job.desc.dst_stride = 0;
      end
      default: $fatal(1, "unknown rejection %s", kind);
    endcase
    job.stimulus = kind;
    prepare_output(job);
    return job;
  endfunction

  // a legal job whose input or output ends on the last byte below 2^40
  function ppl_tb_job legal_at_top(bit output_side, ppl_tb_size_t size = ppl_tb_sizes::make(7));
    ppl_tb_job job = legal_size(size, rng.chance(50), "gauss");
    longint unsigned top = (longint'(1) << AddrWidth) - 4 * job.full_size();
    if (output_side) begin
      job.desc.dst_addr = top;
      prepare_output(job);
    end else begin
      job.desc.src_addr = top;
      fill(job, "gauss");
    end
    job.stimulus = output_side ? "output at top" : "input at top";
    return job;
  endfunction
endclass

