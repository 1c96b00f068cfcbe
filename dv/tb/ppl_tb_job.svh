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
  bit record_acked;
  bit load_started;
  bit abandoned;
  bit completed;
  longint unsigned load_error_cycle;
  longint unsigned record_b_cycle;
  int unsigned read_beats;
  longint unsigned next_read;
  longint unsigned next_write;
  int unsigned next_read_sample;
  int unsigned next_write_sample;
  longint unsigned first_ar_cycle;
  bit [31:0] guards[longint unsigned];
  int unsigned out_aw_beats;
  int unsigned out_b_beats;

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
