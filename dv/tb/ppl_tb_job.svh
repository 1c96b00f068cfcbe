class ppl_tb_job;
  ppl_desc_t desc;
  int unsigned number;
  bit [15:0] index;
  string stimulus = "random";
  ppl_sample_t samples[$];
  ppl_err_e check_error;

  // prediction
  bit predicted;
  logic signed [7:0] exponent;
  logic [15:0] peak;
  logic [15:0] sat_count;
  ppl_sample_t expected[$];

  bit [127:0] record_bits;

  // what the bus showed
  bit fetched;
  bit fetch_error;
  bit load_error;
  bit drain_error;
  bit record_error;
  bit record_written;
  bit abandoned;
  bit completed;
  longint unsigned load_error_cycle;
  longint unsigned record_b_cycle;
  int unsigned read_beats;
  longint unsigned next_read;
  longint unsigned next_write;
  int unsigned out_aw_beats;
  int unsigned out_b_beats;

  function int unsigned p2();
    return int'(desc.p2);
  endfunction

  function bit inverse();
    return desc.inverse;
  endfunction

  function longint unsigned full_size();
    longint unsigned n = longint'(1) << desc.p2;
    for (int k = 0; k < int'(desc.p3); k++) n *= 3;
    for (int k = 0; k < int'(desc.p5); k++) n *= 5;
    return n;
  endfunction

  // sample count used for spans, capped at the largest legal size
  function int unsigned span_size();
    longint unsigned n = full_size();
    return (n > MaxN) ? MaxN : int'(n);
  endfunction

  function int unsigned num_passes();
    return (int'(desc.p2) + 2) / 3 + int'(desc.p3) + int'(desc.p5);
  endfunction

  function longint unsigned src_low();
    return desc.src_addr;
  endfunction

  function longint unsigned src_high();
    longint unsigned stride = (desc.src_stride == 0) ? 1 : desc.src_stride;
    return desc.src_addr + 4 * longint'(span_size() - 1) * stride + 4;
  endfunction

  function longint unsigned dst_low();
    return desc.dst_addr;
  endfunction

  function longint unsigned dst_high();
    longint unsigned stride = (desc.dst_stride == 0) ? 1 : desc.dst_stride;
    return desc.dst_addr + 4 * longint'(span_size() - 1) * stride + 4;
  endfunction

  function longint unsigned src_sample_addr(int unsigned n);
    return desc.src_addr + 4 * longint'(n) * desc.src_stride;
  endfunction

  function longint unsigned dst_sample_addr(int unsigned k);
    return desc.dst_addr + 4 * longint'(k) * desc.dst_stride;
  endfunction

  static function bit last_byte_out_of_range(logic [63:0] addr, longint unsigned n,
                                             logic [15:0] stride);
    logic [79:0] last;
    last = 80'(addr) + 80'(4) * 80'(n - 1) * 80'(stride) + 80'(3);
    return last >= (80'(1) << AddrWidth);
  endfunction

  // descriptor checks in the order the engine applies them
  function ppl_err_e checks();
    longint unsigned n = full_size();
    bit ofdm = desc.p2 >= 7 && desc.p2 <= 12 && desc.p3 == 0 && desc.p5 == 0;
    bit precoding = desc.p2 >= 2 && desc.p3 >= 1 && n <= 3240;

    if (!(ofdm || precoding)) return ErrSize;
    if (desc.mode == ModeReserved) return ErrMode;
    if (desc.mode == ModeFixed) begin
      if (desc.schedule_reserved != 0) return ErrSchedule;
      for (int p = num_passes(); p < 8; p++) if (desc.schedule[3*p+:3] != 0) return ErrSchedule;
    end
    if (desc.src_stride == 0 || desc.dst_stride == 0) return ErrStride;
    if (desc.src_addr[3:0] != 0 || desc.dst_addr[3:0] != 0) return ErrAddress;
    if (last_byte_out_of_range(desc.src_addr, n, desc.src_stride)) return ErrAddress;
    if (last_byte_out_of_range(desc.dst_addr, n, desc.dst_stride)) return ErrAddress;
    if (desc.p3 != 0 || desc.mode != ModeDynamic) return ErrNotSupported;
    if (desc.src_stride != 1 || desc.dst_stride != 1 || desc.fence) return ErrNotSupported;
    return ErrNone;
  endfunction

  function ppl_err_e final_error();
    if (fetch_error) return ErrFetch;
    if (check_error != ErrNone) return check_error;
    if (load_error) return ErrLoad;
    if (drain_error) return ErrDrain;
    return ErrNone;
  endfunction

  function bit may_read();
    return !fetch_error && check_error == ErrNone;
  endfunction

  function bit may_write();
    return may_read() && !load_error;
  endfunction

  function int unsigned beats();
    return span_size() / BeatSamples;
  endfunction

  function string describe();
    return $sformatf(
        "job %0d (index %0d, size %0d, %s, mode %0d, tag 0x%04h, %s)",
        number,
        index,
        full_size(),
        desc.inverse ? "inverse" : "forward",
        int'(desc.mode),
        desc.tag,
        stimulus
    );
  endfunction
endclass
