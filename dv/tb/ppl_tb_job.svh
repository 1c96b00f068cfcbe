typedef struct packed {
  logic [3:0] p2;
  logic [2:0] p3;
  logic [1:0] p5;
} ppl_tb_size_t;

typedef ppl_tb_size_t ppl_tb_size_q[$];

// the two legal size classes
class ppl_tb_sizes;
  static function longint unsigned points(ppl_tb_size_t size);
    longint unsigned n = longint'(1) << size.p2;
    for (int k = 0; k < int'(size.p3); k++) n *= 3;
    for (int k = 0; k < int'(size.p5); k++) n *= 5;
    return n;
  endfunction

  static function bit ofdm(ppl_tb_size_t size);
    return size.p2 >= 7 && size.p2 <= 12 && size.p3 == 0 && size.p5 == 0;
  endfunction

  static function bit precoding(ppl_tb_size_t size);
    return size.p2 >= 2 && size.p3 >= 1 && points(size) <= 3240;
  endfunction

  static function bit legal(ppl_tb_size_t size);
    return ofdm(size) || precoding(size);
  endfunction

  static function ppl_tb_size_t make(int unsigned p2, int unsigned p3 = 0, int unsigned p5 = 0);
    ppl_tb_size_t size;
    size.p2 = 4'(p2);
    size.p3 = 3'(p3);
    size.p5 = 2'(p5);
    return size;
  endfunction

  // legal sizes of one class up to a limit, smallest first
  static function ppl_tb_size_q list(bit precoding_class, longint unsigned limit = MaxN);
    ppl_tb_size_q sizes;
    for (int unsigned n = 2; n <= limit; n++) begin
      int unsigned  rest = n;
      ppl_tb_size_t size = '0;
      while (rest % 2 == 0) begin
        rest /= 2;
        size.p2++;
      end
      while (rest % 3 == 0) begin
        rest /= 3;
        size.p3++;
      end
      while (rest % 5 == 0) begin
        rest /= 5;
        size.p5++;
      end
      if (rest != 1) continue;
      if (precoding_class ? precoding(size) : ofdm(size)) sizes.push_back(size);
    end
    return sizes;
  endfunction

  static function string name(ppl_tb_size_t size);
    return $sformatf("%0d (2^%0d 3^%0d 5^%0d)", points(size), size.p2, size.p3, size.p5);
  endfunction
endclass

// descriptor checks in the order the engine applies them
typedef enum bit [2:0] {
  CheckNone,
  CheckSize,
  CheckMode,
  CheckSchedule,
  CheckStride,
  CheckAddress
} ppl_tb_check_e;

typedef enum bit [1:0] {
  BandSmall,
  BandPrecoding,
  BandOfdm,
  BandFull
} ppl_tb_band_e;

typedef enum bit [2:0] {
  PlaceHeap,
  PlacePageEnd,
  PlaceTop,
  PlaceMisaligned,
  PlaceBeyond,
  PlaceWild
} ppl_tb_place_e;

// N and the pass count from the exponents, for every encodable descriptor. Both are written
// as tables, because a multiplier or divider in a constraint makes every solver call slower.
`define PPL_TB_POWER3(k) ((p3 == 0) ? 40'd``k : (p3 == 1) ? 40'd``k * 3 : (p3 == 2) ? 40'd``k * 9 : \
    (p3 == 3) ? 40'd``k * 27 : (p3 == 4) ? 40'd``k * 81 : (p3 == 5) ? 40'd``k * 243 : \
    (p3 == 6) ? 40'd``k * 729 : 40'd``k * 2187)
`define PPL_TB_POINTS \
  (((p5 == 0) ? `PPL_TB_POWER3(1) : (p5 == 1) ? `PPL_TB_POWER3(5) : (p5 == 2) ? `PPL_TB_POWER3(25) : \
    `PPL_TB_POWER3(125)) << p2)
`define PPL_TB_PASSES \
  (((p2 == 0) ? 0 : (p2 <= 3) ? 1 : (p2 <= 6) ? 2 : (p2 <= 9) ? 3 : (p2 <= 12) ? 4 : 5) + p3 + p5)

class ppl_tb_job_item;
  rand bit [3:0] p2;
  rand bit [2:0] p3;
  rand bit [1:0] p5;
  rand ppl_tb_band_e band;
  rand bit inverse;
  rand ppl_mode_e mode;
  rand bit [23:0] pass_shift;
  rand bit [3:0] out_shift;
  rand bit [3:0] schedule_reserved;
  rand bit fence;
  rand bit [15:0] tag;
  rand bit [15:0] src_stride;
  rand bit [15:0] dst_stride;
  rand ppl_tb_place_e src_place;
  rand ppl_tb_place_e dst_place;
  rand bit [7:0] src_slot;
  rand bit [7:0] dst_slot;
  rand bit [3:0] src_skew;
  rand bit [3:0] dst_skew;
  rand bit [4:0] src_wild;
  rand bit [4:0] dst_wild;
  rand ppl_tb_check_e first;
  rand bit [3:0] later;
  rand bit noise;
  rand bit [2:0] reserved_bits;
  rand bit [31:0] reserved_word;

  // shares in percent
  int unsigned precoding_pct = 50;
  int unsigned small_pct = 25;
  int unsigned full_pct = 25;

  // buffers and payload
  bit build = 1;
  ppl_tb_alloc alloc;
  longint unsigned room;
  string stimulus = "gauss";
  real sigma = 5792.6;
  real sigma_low = 90.5;
  int unsigned tone_bin = 1;
  bit tone_inverse;
  ppl_desc_t desc;
  ppl_sample_t payload[$];

  // the first failing check, and in later[c - CheckMode] any later one that fails too
  constraint c_checks {
    ((p2 inside {[7 : 12]} && p3 == 0 && p5 == 0) ||
     (p2 >= 2 && p3 != 0 && `PPL_TB_POINTS <= 3240)) == (first != CheckSize);
    (mode == ModeReserved) == (first == CheckMode || later[0]);
    (mode == ModeFixed && (schedule_reserved != 0 || (pass_shift >> (3 * `PPL_TB_PASSES)) != 0)) ==
        (first == CheckSchedule || later[1]);
    (src_stride == 0 || dst_stride == 0) == (first == CheckStride || later[2]);
    (src_place >= PlaceMisaligned || dst_place >= PlaceMisaligned) ==
        (first == CheckAddress || later[3]);
    first == CheckNone -> later == 0;
    first >= CheckMode -> !later[0];
    first >= CheckSchedule -> !later[1];
    first >= CheckStride -> !later[2];
    first >= CheckAddress -> !later[3];
  }

  constraint c_bands {
    first != CheckSize -> (band == BandFull) == (p3 == 0 && p2 == 12);
    first != CheckSize -> (band == BandOfdm) == (p3 == 0 && p2 != 12);
    first != CheckSize -> (band == BandSmall) == (p3 != 0 && `PPL_TB_POINTS <= 48);
  }

  constraint c_places {
    src_place == PlacePageEnd -> src_slot >= 240;
    dst_place == PlacePageEnd -> dst_slot >= 240;
    src_place == PlaceMisaligned -> src_skew != 0;
    dst_place == PlaceMisaligned -> dst_skew != 0;
    src_place == PlaceWild -> src_wild < 24;
    dst_place == PlaceWild -> dst_wild < 24;
  }

  // Defaults, switched off by the draws that need something else. c_legal and c_unit_stride
  // go off through allow_rejection() and vary_strides() only.
  constraint c_legal {first == CheckNone;}
  constraint c_single {later == 0;}
  constraint c_dynamic {mode == ModeDynamic;}
  constraint c_unfenced {fence == 0;}
  constraint c_unit_stride {
    src_stride <= 1;
    dst_stride <= 1;
  }
  constraint c_heap {
    !(src_place inside {PlaceTop, PlaceBeyond});
    !(dst_place inside {PlaceTop, PlaceBeyond});
  }

  // A dist value is fixed by Verilator before it solves, so a draw that pins a weighted
  // field must switch its weights off or set them to zero, or randomize() fails.
  constraint c_size_weight {
    band dist {
      BandSmall := precoding_pct * small_pct,
      BandPrecoding := precoding_pct * (100 - small_pct),
      BandOfdm := (100 - precoding_pct) * (100 - full_pct),
      BandFull := (100 - precoding_pct) * full_pct
    };
  }
  constraint c_place_weight {
    src_place dist {
      PlaceHeap := 3,
      PlacePageEnd := 1
    };
    dst_place dist {
      PlaceHeap := 3,
      PlacePageEnd := 1
    };
  }
  constraint c_stride_weight {
    src_stride dist {
      1 := 1,
      [2 : 4] :/ 1,
      [5 : 65535] :/ 1
    };
    dst_stride dist {
      1 := 1,
      [2 : 4] :/ 1,
      [5 : 65535] :/ 1
    };
  }

  // A zero tag would look like the tag of a FETCH record. The constraint is soft because
  // each call is solved afresh by Verilator only while the item holds a soft constraint,
  // and otherwise near-identical descriptors come out of one cached hash cell.
  constraint c_direct_solve {soft tag != 0;}

  // Fields that the defaults fix are left out of the solve, because each fixed bit costs
  // the solver about one more round trip per call. The two switches below hand them back.
  function void defaults();
    constraint_mode(1);
    c_stride_weight.constraint_mode(0);
    hold_strides(1);
    first = CheckNone;
    later = '0;
    first.rand_mode(0);
    later.rand_mode(0);
    build = 1;
    room  = 0;
  endfunction

  function void hold_strides(bit held);
    src_stride = 1;
    dst_stride = 1;
    src_stride.rand_mode(!held);
    dst_stride.rand_mode(!held);
  endfunction

  function void vary_strides();
    c_unit_stride.constraint_mode(0);
    hold_strides(0);
  endfunction

  function void allow_rejection();
    c_legal.constraint_mode(0);
    c_place_weight.constraint_mode(0);
    first.rand_mode(1);
    later.rand_mode(1);
    hold_strides(0);
  endfunction

  function ppl_tb_size_t exponents();
    return ppl_tb_sizes::make(p2, p3, p5);
  endfunction

  function int unsigned span_points();
    longint unsigned n = ppl_tb_sizes::points(exponents());
    return (n > MaxN) ? MaxN : int'(n);
  endfunction

  function longint unsigned place(ppl_tb_place_e where, bit [15:0] stride, bit [7:0] slot,
                                  bit [3:0] skew, bit [4:0] wild);
    longint unsigned top = longint'(1) << AddrWidth;
    longint unsigned pitch = (stride == 0) ? 4 : 4 * longint'(stride);
    longint unsigned span = pitch * longint'(span_points() - 1) + 4;
    longint unsigned bytes = 8 * longint'(span_points());
    longint unsigned addr;
    if (bytes < span + 64) bytes = span + 64;
    if (bytes < room) bytes = room;
    if (where == PlaceTop) return ((top - span) >> 4) << 4;
    if (where == PlaceBeyond) return ((top - span) | 15) + 1;
    addr = alloc.take(bytes, 16 * longint'(slot));
    if (where == PlaceMisaligned) addr += skew;
    if (where == PlaceWild) addr |= longint'(1) << (AddrWidth + wild);
    return addr;
  endfunction

  function void post_randomize();
    desc = '0;
    desc.p2 = p2;
    desc.p3 = p3;
    desc.p5 = p5;
    desc.inverse = inverse;
    desc.mode = mode;
    desc.fence = fence;
    desc.tag = tag;
    desc.src_stride = src_stride;
    desc.dst_stride = dst_stride;
    desc.schedule = {out_shift, pass_shift};
    desc.schedule_reserved = schedule_reserved;

    // bits the engine must ignore, zero on a quiet descriptor
    if (noise) begin
      desc.reserved_lo = reserved_bits[0];
      desc.reserved_hi = reserved_bits[2:1];
      desc.reserved = reserved_word;
    end else if (mode != ModeFixed) begin
      desc.schedule = '0;
      desc.schedule_reserved = '0;
    end

    payload.delete();
    if (!build) return;
    desc.src_addr = place(src_place, src_stride, src_slot, src_skew, src_wild);
    desc.dst_addr = place(dst_place, dst_stride, dst_slot, dst_skew, dst_wild);
    for (int unsigned n = 0; n < span_points(); n++)
    payload.push_back(sample (stimulus, n, span_points()));
  endfunction

  function ppl_sample_t sample (string stimulus, int unsigned n, int unsigned size);
    ppl_sample_t value = '0;
    case (stimulus)
      "gauss": begin
        value.i = 16'(ppl_tb_gauss(sigma));
        value.q = 16'(ppl_tb_gauss(sigma));
      end
      "gauss_low": begin
        value.i = 16'(ppl_tb_gauss(sigma_low));
        value.q = 16'(ppl_tb_gauss(sigma_low));
      end
      "uniform": value = $urandom;
      "dc": begin
        value.i = 16'sd32767;
        value.q = 16'sd32767;
      end
      "dc_negative": begin
        value.i = -16'sd32768;
        value.q = -16'sd32768;
      end
      "alternate": begin
        value.i = n[0] ? -16'sd32768 : 16'sd32767;
        value.q = n[0] ? 16'sd32767 : -16'sd32768;
      end
      "impulse_last":
      if (n == size - 1) begin
        value.i = 16'sd32767;
        value.q = -16'sd32768;
      end
      "conjugate_pair": if (n == 0 || n == 64) value.q = 16'sd16384;
      "conjugate_single": if (n == 0) value.q = 16'sd16384;
      "zero": value = '0;
      "q_min": begin
        value.i = n[0] ? -16'sd32768 : 16'sd32767;
        value.q = -16'sd32768;
      end
      "tone_max", "tone_sign": begin
        real angle = 2.0 * 3.14159265358979323846 * real'((longint'(n) * tone_bin) % size) /
            real'(size);
        real re = $cos(angle);
        real im = tone_inverse ? -$sin(angle) : $sin(angle);
        if (stimulus == "tone_sign") begin
          value.i = (re >= 0.0) ? 16'sd32767 : -16'sd32768;
          value.q = (im >= 0.0) ? 16'sd32767 : -16'sd32768;
        end else begin
          value.i = 16'($rtoi(re * 32767.0 + ((re >= 0.0) ? 0.5 : -0.5)));
          value.q = 16'($rtoi(im * 32767.0 + ((im >= 0.0) ? 0.5 : -0.5)));
        end
      end
      "pair_max": begin
        value.i = (n % 2 == 0) ? 16'sd32767 : -16'sd32768;
        value.q = (n % 3 == 0) ? 16'sd32767 : -16'sd32768;
      end
      default: $fatal(1, "unknown stimulus %s", stimulus);
    endcase
    return value;
  endfunction
endclass

class ppl_tb_job;
  ppl_desc_t desc;
  int unsigned number;
  int unsigned serial;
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
  bit record_acked;
  bit load_started;
  bit abandoned;
  bit completed;
  longint unsigned load_error_cycle;
  longint unsigned record_b_cycle;
  int unsigned read_beats;
  longint unsigned next_write;
  int unsigned next_write_sample;
  longint unsigned first_ar_cycle;
  bit [31:0] guards[longint unsigned];
  int unsigned out_aw_beats;
  int unsigned out_b_beats;

  // earlier jobs that share an output word, and this job's own writes by sample
  ppl_tb_job output_predecessors[$];
  int unsigned out_count[int unsigned];
  bit [3:0] out_mask[int unsigned];
  bit [31:0] out_data[int unsigned];

  function int unsigned p2();
    return int'(desc.p2);
  endfunction

  function bit inverse();
    return desc.inverse;
  endfunction

  function ppl_tb_size_t exponents();
    return ppl_tb_sizes::make(desc.p2, desc.p3, desc.p5);
  endfunction

  function bit precoding();
    return ppl_tb_sizes::precoding(exponents());
  endfunction

  function longint unsigned full_size();
    return ppl_tb_sizes::points(exponents());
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

  // spans rounded out to whole beats
  function longint unsigned src_end();
    return ((src_high() + 15) >> 4) << 4;
  endfunction

  function longint unsigned dst_end();
    return ((dst_high() + 15) >> 4) << 4;
  endfunction

  function longint unsigned src_sample_addr(int unsigned n);
    return desc.src_addr + 4 * longint'(n) * desc.src_stride;
  endfunction

  function longint unsigned dst_sample_addr(int unsigned k);
    return desc.dst_addr + 4 * longint'(k) * desc.dst_stride;
  endfunction

  // sample number of an output word, if the word holds one
  function bit dst_sample_at(longint unsigned word, output int unsigned k);
    longint unsigned pitch = 4 * longint'(desc.dst_stride);
    k = 0;
    if (pitch == 0 || word < dst_low() || word >= dst_high()) return 0;
    if ((word - dst_low()) % pitch != 0) return 0;
    k = int'((word - dst_low()) / pitch);
    return 1;
  endfunction

  // strobes set on exactly this job's samples in every beat of an output burst
  function bit strobes_fit(longint unsigned addr, int unsigned len,
                           logic [StrobeWidth-1:0] strb[$]);
    int unsigned k;
    if (strb.size() != len + 1) return 0;
    for (int unsigned beat = 0; beat <= len; beat++)
    for (int unsigned lane = 0; lane < 4; lane++)
    if ((strb[beat][4*lane+:4] != 0) != dst_sample_at(addr + 16 * beat + 4 * lane, k)) return 0;
    return 1;
  endfunction

  function bit shares_output_word(ppl_tb_job other);
    ppl_tb_job   fewer = (span_size() <= other.span_size()) ? this : other;
    ppl_tb_job   more = (fewer == this) ? other : this;
    int unsigned k;
    if (dst_low() >= other.dst_high() || other.dst_low() >= dst_high()) return 0;
    for (int unsigned n = 0; n < fewer.span_size(); n++)
    if (more.dst_sample_at(fewer.dst_sample_addr(n), k)) return 1;
    return 0;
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

    if (!ppl_tb_sizes::legal(exponents())) return ErrSize;
    if (desc.mode == ModeReserved) return ErrMode;
    if (desc.mode == ModeFixed) begin
      if (desc.schedule_reserved != 0) return ErrSchedule;
      for (int p = num_passes(); p < 8; p++) if (desc.schedule[3*p+:3] != 0) return ErrSchedule;
    end
    if (desc.src_stride == 0 || desc.dst_stride == 0) return ErrStride;
    if (desc.src_addr[3:0] != 0 || desc.dst_addr[3:0] != 0) return ErrAddress;
    if (last_byte_out_of_range(desc.src_addr, n, desc.src_stride)) return ErrAddress;
    if (last_byte_out_of_range(desc.dst_addr, n, desc.dst_stride)) return ErrAddress;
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

  // client beats of a load or an output at the given stride
  function int unsigned beats_at(int unsigned stride);
    longint unsigned n = span_size();
    if (stride >= 5) return int'(n);
    return int'(((n - 1) * stride + 1 + BeatSamples - 1) / BeatSamples);
  endfunction

  // load bursts in order, split at 256-byte boundaries, or one per sample from stride 5
  function int unsigned load_bursts();
    if (desc.src_stride >= 5) return span_size();
    return int'(((src_end() - 1) >> 8) - (src_low() >> 8)) + 1;
  endfunction

  function void load_burst(int unsigned k, output longint unsigned addr, output int unsigned len);
    longint unsigned last;
    if (desc.src_stride >= 5) begin
      addr = src_sample_addr(k) & ~longint'(15);
      len  = 0;
      return;
    end
    addr = (k == 0) ? src_low() : ((src_low() >> 8) + k) << 8;
    last = ((addr >> 8) + 1) << 8;
    if (last > src_end()) last = src_end();
    len = int'((last - addr) >> 4) - 1;
  endfunction

  function bit load_burst_is(int unsigned k, longint unsigned addr, int unsigned len);
    longint unsigned want_addr;
    int unsigned want_len;
    if (k >= load_bursts()) return 0;
    load_burst(k, want_addr, want_len);
    return want_addr == addr && want_len == len;
  endfunction

  // whether the load from burst k on reads exactly what the other job's does from burst j on
  function bit same_load_from(int unsigned k, ppl_tb_job other, int unsigned j);
    longint unsigned addr;
    int unsigned len;
    int unsigned left = load_bursts() - k;
    if (k > load_bursts() || j > other.load_bursts() || other.load_bursts() - j != left) return 0;
    if (left == 0) return 1;
    if (desc.src_stride < 5 && other.desc.src_stride < 5) begin
      load_burst(k, addr, len);
      return src_end() == other.src_end() && other.load_burst_is(j, addr, len);
    end
    if (desc.src_stride == other.desc.src_stride)
      return src_sample_addr(k) == other.src_sample_addr(j);
    for (int unsigned step = 0; step < left; step++) begin
      load_burst(k + step, addr, len);
      if (!other.load_burst_is(j + step, addr, len)) return 0;
    end
    return 1;
  endfunction

  function int unsigned in_beats();
    return beats_at(desc.src_stride);
  endfunction

  function int unsigned out_beats();
    return beats_at(desc.dst_stride);
  endfunction

  function string describe();
    string fenced = desc.fence ? ", fenced" : ", unfenced";
    return $sformatf(
        "job %0d (index %0d, size %0d, %s, mode %0d, strides %0d/%0d%s, tag 0x%04h, %s)",
        number,
        index,
        full_size(),
        desc.inverse ? "inverse" : "forward",
        int'(desc.mode),
        desc.src_stride,
        desc.dst_stride,
        fenced,
        desc.tag,
        stimulus
    );
  endfunction
endclass
