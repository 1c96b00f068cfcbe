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
  bit ignored_bits = 1;

  function new(ppl_tb_rand rng, ppl_tb_mem mem, ppl_tb_alloc alloc);
    this.rng   = rng;
    this.mem   = mem;
    this.alloc = alloc;
  endfunction

  function ppl_tb_job legal(int unsigned p2, bit inverse, string stimulus = "gauss",
                            longint unsigned room = 0);
    ppl_tb_job   job = new();
    int unsigned size = 1 << p2;
    if (room == 0) room = 8 * size;
    job.desc = '0;
    job.desc.p2 = 4'(p2);
    job.desc.inverse = inverse;
    job.desc.mode = ModeDynamic;
    job.desc.tag = 16'(rng.next());
    job.desc.src_stride = 1;
    job.desc.dst_stride = 1;
    job.desc.src_addr = alloc.take(room, rng.range(0, 15));
    job.desc.dst_addr = alloc.take(room, rng.range(0, 15));

    // bits the engine must ignore in dynamic mode
    if (ignored_bits && rng.chance(50)) begin
      job.desc.reserved_lo = 1'(rng.next());
      job.desc.reserved_hi = 2'(rng.next());
      job.desc.schedule = 28'(rng.next());
      job.desc.schedule_reserved = 4'(rng.next());
      job.desc.reserved = 32'(rng.next());
    end
    fill(job, stimulus);
    mem.fill(job.desc.dst_addr, size, 32'hDEAD_BEEF);
    return job;
  endfunction

  function ppl_tb_job random_legal(string stimulus = "gauss");
    return legal(rng.range(7, 12), rng.chance(50), stimulus);
  endfunction

  function ppl_tb_job small_legal(string stimulus = "gauss");
    return legal(rng.range(7, 9), rng.chance(50), stimulus);
  endfunction

  function ppl_sample_t stimulus_sample(string stimulus, int unsigned n, int unsigned size);
    ppl_sample_t sample = '0;
    case (stimulus)
      "gauss": begin
        sample.i = 16'(rng.gauss(sigma));
        sample.q = 16'(rng.gauss(sigma));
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
      default: $fatal(1, "unknown stimulus %s", stimulus);
    endcase
    return sample;
  endfunction

  function void fill(ppl_tb_job job, string stimulus);
    int unsigned size = job.span_size();
    job.stimulus = stimulus;
    for (int unsigned n = 0; n < size; n++)
    mem.write_word(job.src_sample_addr(n), stimulus_sample(stimulus, n, size));
  endfunction

  // a descriptor that fails a check, or needs a feature not yet built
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
      "precoding": begin
        job.desc.p2 = 4'(rng.range(2, 4));
        job.desc.p3 = 1;
        job.desc.p5 = 2'(rng.range(0, 2));
      end
      "precoding_largest": begin
        job.desc.p2 = 3;
        job.desc.p3 = 4;
        job.desc.p5 = 1;
      end
      "fixed": begin
        job.desc.mode = ModeFixed;
        job.desc.schedule_reserved = 0;
        job.desc.schedule = '0;
        for (int p = 0; p < job.num_passes(); p++) job.desc.schedule[3*p+:3] = 3'(rng.range(0, 7));
        job.desc.schedule[27:24] = 4'(rng.range(0, 15));
      end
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
    return job;
  endfunction

  // a legal job whose input or output ends on the last byte below 2^40
  function ppl_tb_job legal_at_top(bit output_side);
    ppl_tb_job job = legal(7, rng.chance(50), "gauss");
    longint unsigned top = (longint'(1) << AddrWidth) - 4 * job.full_size();
    if (output_side) begin
      job.desc.dst_addr = top;
      mem.fill(top, job.full_size(), 32'hDEAD_BEEF);
    end else begin
      job.desc.src_addr = top;
      fill(job, "gauss");
    end
    job.stimulus = output_side ? "output at top" : "input at top";
    return job;
  endfunction
endclass
