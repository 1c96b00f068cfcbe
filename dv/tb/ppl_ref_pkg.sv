// The classes share the package's file. Verilator reports class members as unused although
// they are read, and the LOAD and DRAIN codes are kept for the scoreboard.
/* verilator lint_off DECLFILENAME */
/* verilator lint_off UNUSEDSIGNAL */
/* verilator lint_off UNUSEDPARAM */
package ppl_ref_pkg;

  // completion codes
  localparam int unsigned ErrorNone = 0;
  localparam int unsigned ErrorSize = 1;
  localparam int unsigned ErrorMode = 2;
  localparam int unsigned ErrorSchedule = 3;
  localparam int unsigned ErrorStride = 4;
  localparam int unsigned ErrorAddress = 5;
  localparam int unsigned ErrorFetch = 6;
  localparam int unsigned ErrorLoad = 7;
  localparam int unsigned ErrorDrain = 8;
  localparam int unsigned ErrorNotSupported = 9;

  // scaling modes
  localparam int unsigned ModeDynamic = 0;
  localparam int unsigned ModeFixed = 1;
  localparam int unsigned ModeUnscaled = 2;
  localparam int unsigned ModeIllegal = 3;

  // number formats
  localparam int unsigned SampleBits = 16;
  localparam longint SampleHigh = 32767;
  localparam longint SampleLow = -32768;
  localparam int MinOutputShift = -15;
  localparam int MaxOutputShift = 5;
  localparam int unsigned OperandBits = 18;
  localparam int unsigned WordBits = 20;
  localparam int unsigned TwiddleFracBits = 16;
  localparam int unsigned TwiddlePoints = 4096;
  localparam int unsigned Table3Points = 729;
  localparam int unsigned Table5Points = 125;
  localparam longint RotationK = 46341;
  localparam longint WinogradS3 = 56756;
  localparam longint WinogradK2 = 36636;
  localparam longint WinogradS1 = 62328;
  localparam longint WinogradS12 = 100850;
  localparam longint WinogradS1M2 = 23807;
  localparam int unsigned NumGroups = 3;
  localparam int unsigned SatCountMax = 65535;
  localparam int unsigned MaxPassFields = 8;
  localparam int unsigned MaxAddressBits = 40;

  class ppl_ref_result;
    int unsigned        error;
    int                 exponent;
    int unsigned        peak;
    int unsigned        sat_count;
    bit          [31:0] out       [];
  endclass

  class ppl_ref_desc;
    int unsigned p2;
    int unsigned p3;
    int unsigned p5;
    bit inverse;
    int unsigned mode;
    bit fence;
    bit [63:0] src;
    bit [63:0] dst;
    int unsigned src_stride;
    int unsigned dst_stride;
    bit [23:0] pass_shift;
    int unsigned out_shift;
    bit [3:0] schedule_reserved;

    function new(bit [255:0] desc);
      p2 = 32'(desc[3:0]);
      p3 = 32'(desc[6:4]);
      p5 = 32'(desc[9:8]);
      inverse = desc[12];
      mode = 32'(desc[14:13]);
      fence = desc[15];
      src = desc[95:32];
      dst = desc[159:96];
      src_stride = 32'(desc[175:160]);
      dst_stride = 32'(desc[191:176]);
      pass_shift = desc[215:192];
      out_shift = 32'(desc[219:216]);
      schedule_reserved = desc[223:220];
    endfunction
  endclass

  class ppl_ref_model;
    longint twiddle_re[TwiddlePoints];
    longint twiddle_im[TwiddlePoints];
    longint twiddle3_re[Table3Points];
    longint twiddle3_im[Table3Points];
    longint twiddle5_re[Table5Points];
    longint twiddle5_im[Table5Points];
    protected int unsigned sat_events;

    // The 729- and 125-point tables are built from their first half and mirrored, as the
    // engine holds them, so that a near-tie in $cos or $sin cannot split the two halves.
    function new();
      real angle;
      for (int k = 0; k < TwiddlePoints; k++) begin
        angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(TwiddlePoints);
        twiddle_re[k] = longint'($cos(angle) * 65536.0);
        twiddle_im[k] = longint'(-$sin(angle) * 65536.0);
      end
      for (int k = 0; k <= Table3Points / 2; k++) begin
        angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(Table3Points);
        twiddle3_re[k] = longint'($cos(angle) * 65536.0);
        twiddle3_im[k] = longint'(-$sin(angle) * 65536.0);
        if (k != 0) begin
          twiddle3_re[Table3Points-k] = twiddle3_re[k];
          twiddle3_im[Table3Points-k] = -twiddle3_im[k];
        end
      end
      for (int k = 0; k <= Table5Points / 2; k++) begin
        angle = 2.0 * 3.14159265358979323846 * real'(k) / real'(Table5Points);
        twiddle5_re[k] = longint'($cos(angle) * 65536.0);
        twiddle5_im[k] = longint'(-$sin(angle) * 65536.0);
        if (k != 0) begin
          twiddle5_re[Table5Points-k] = twiddle5_re[k];
          twiddle5_im[Table5Points-k] = -twiddle5_im[k];
        end
      end
    endfunction

    // operators
    static function longint rnd(longint v, int k);
      longint quotient;
      longint remainder;
      longint half;
      if (k <= 0) return v;
      quotient = v >>> k;
      remainder = v - (quotient <<< k);
      half = longint'(1) <<< (k - 1);
      if (remainder > half || (remainder == half && quotient[0])) quotient++;
      return quotient;
    endfunction

    static function longint sh(longint v, int s);
      if (s > 0) return rnd(v, s);
      return v <<< (-s);
    endfunction

    function longint sat(longint v, int width);
      longint high;
      longint low;
      high = (longint'(1) <<< (width - 1)) - 1;
      low  = -(longint'(1) <<< (width - 1));
      if (v > high) begin
        sat_events++;
        return high;
      end
      if (v < low) begin
        sat_events++;
        return low;
      end
      return v;
    endfunction

    static function int bits(longint unsigned p);
      int position;
      position = 0;
      while (p != 0) begin
        position++;
        p >>= 1;
      end
      return position;
    endfunction

    static function longint unsigned mag(longint v);
      longint flipped;
      flipped = v ^ (v >>> (WordBits - 1));
      return flipped & ((longint'(1) <<< (WordBits - 1)) - 1);
    endfunction

    static function int unsigned magnitude(longint v);
      return int'((v < 0) ? -v : v);
    endfunction

    static function longint to_signed16(bit [15:0] v);
      return longint'(signed'(v));
    endfunction

    // sizes
    function int unsigned size_of(bit [255:0] desc);
      ppl_ref_desc fields;
      longint size;
      fields = new(desc);
      size   = (longint'(1) <<< fields.p2) * (3 ** fields.p3) * (5 ** fields.p5);
      if (fields.p2 >= 7 && fields.p2 <= 12 && fields.p3 == 0 && fields.p5 == 0) return int'(size);
      if (fields.p2 >= 2 && fields.p3 >= 1 && size <= 3240) return int'(size);
      return 0;
    endfunction

    static function int unsigned pass_count(ppl_ref_desc fields);
      return (fields.p2 + 2) / 3 + fields.p3 + fields.p5;
    endfunction

    static function bit span_too_high(bit [63:0] base, int unsigned stride, int unsigned size);
      bit [71:0] last_byte;
      last_byte = 72'(base) + 72'(4) * 72'(size - 1) * 72'(stride) + 72'(3);
      return last_byte >= (72'(1) << MaxAddressBits);
    endfunction

    // descriptor checks in order
    function int unsigned check(bit [255:0] desc, bit fetch_error);
      ppl_ref_desc fields;
      int unsigned size;
      int unsigned passes;
      fields = new(desc);

      if (fetch_error) return ErrorFetch;

      size = size_of(desc);
      if (size == 0) return ErrorSize;

      if (fields.mode == ModeIllegal) return ErrorMode;

      if (fields.mode == ModeFixed) begin
        passes = pass_count(fields);
        if (fields.schedule_reserved != 0) return ErrorSchedule;
        for (int p = passes; p < MaxPassFields; p++) begin
          if (fields.pass_shift[3*p+:3] != 0) return ErrorSchedule;
        end
      end

      if (fields.src_stride == 0 || fields.dst_stride == 0) return ErrorStride;

      if (fields.src[3:0] != 0 || fields.dst[3:0] != 0) return ErrorAddress;
      if (span_too_high(fields.src, fields.src_stride, size)) return ErrorAddress;
      if (span_too_high(fields.dst, fields.dst_stride, size)) return ErrorAddress;

      return ErrorNone;
    endfunction

    function ppl_ref_result predict(bit [255:0] desc, bit fetch_error, bit [31:0] samples[]);
      ppl_ref_result result;
      ppl_ref_desc   fields;
      result = new();
      result.error = check(desc, fetch_error);
      if (result.error != ErrorNone) return result;

      fields = new(desc);
      if (samples.size() != size_of(desc)) begin
        $fatal(1, "ppl_ref_model: %0d samples for a %0d-point job", samples.size(), size_of(desc));
      end
      transform(fields, samples, result);
      return result;
    endfunction

    // radix-r dft helpers
    static function void rotate(longint x, longint y, int quarter, output longint re,
                                output longint im);
      case (quarter % 4)
        0: begin
          re = x;
          im = y;
        end
        1: begin
          re = y;
          im = -x;
        end
        2: begin
          re = -x;
          im = -y;
        end
        default: begin
          re = -y;
          im = x;
        end
      endcase
    endfunction

    static function void dft4(longint in_re[4], longint in_im[4], output longint out_re[4],
                              output longint out_im[4]);
      longint re;
      longint im;
      for (int k = 0; k < 4; k++) begin
        out_re[k] = 0;
        out_im[k] = 0;
        for (int m = 0; m < 4; m++) begin
          rotate(in_re[m], in_im[m], m * k, re, im);
          out_re[k] += re;
          out_im[k] += im;
        end
      end
    endfunction

    // Returns y for radices 2, 4 and 8, about 2 * y for radix 3 and 4 * y for radix 5.
    static function void kernel(int radix, longint t_re[8], longint t_im[8], output longint y_re[8],
                                output longint y_im[8]);
      longint u_re[4], u_im[4], v_re[4], v_im[4];
      longint even_re[4], even_im[4], odd_re[4], odd_im[4];
      longint x, y;
      longint sum_re, sum_im, diff_re, diff_im, centre_re, centre_im, w_re, w_im;
      longint a1_re, a1_im, b1_re, b1_im, a2_re, a2_im, b2_re, b2_im;
      longint all_re, all_im, d_re, d_im, b_re, b_im;
      longint m2_re, m2_im, m3_re, m3_im, m4_re, m4_im, m5_re, m5_im;
      longint p1_re, p1_im, p2_re, p2_im, q1_re, q1_im, q2_re, q2_im;
      y_re = '{default: 0};
      y_im = '{default: 0};
      case (radix)
        2: begin
          y_re[0] = t_re[0] + t_re[1];
          y_im[0] = t_im[0] + t_im[1];
          y_re[1] = t_re[0] - t_re[1];
          y_im[1] = t_im[0] - t_im[1];
        end
        3: begin
          sum_re = t_re[1] + t_re[2];
          sum_im = t_im[1] + t_im[2];
          diff_re = t_re[1] - t_re[2];
          diff_im = t_im[1] - t_im[2];

          centre_re = 2 * t_re[0] - sum_re;
          centre_im = 2 * t_im[0] - sum_im;
          w_re = rnd(WinogradS3 * diff_re, 15);
          w_im = rnd(WinogradS3 * diff_im, 15);

          // -i * w is (w_im, -w_re)
          y_re[0] = 2 * t_re[0] + 2 * sum_re;
          y_im[0] = 2 * t_im[0] + 2 * sum_im;
          y_re[1] = centre_re + w_im;
          y_im[1] = centre_im - w_re;
          y_re[2] = centre_re - w_im;
          y_im[2] = centre_im + w_re;
        end
        4: begin
          for (int m = 0; m < 4; m++) begin
            u_re[m] = t_re[m];
            u_im[m] = t_im[m];
          end
          dft4(u_re, u_im, even_re, even_im);
          for (int k = 0; k < 4; k++) begin
            y_re[k] = even_re[k];
            y_im[k] = even_im[k];
          end
        end
        5: begin
          a1_re = t_re[1] + t_re[4];
          a1_im = t_im[1] + t_im[4];
          b1_re = t_re[1] - t_re[4];
          b1_im = t_im[1] - t_im[4];
          a2_re = t_re[2] + t_re[3];
          a2_im = t_im[2] + t_im[3];
          b2_re = t_re[2] - t_re[3];
          b2_im = t_im[2] - t_im[3];

          all_re = a1_re + a2_re;
          all_im = a1_im + a2_im;
          d_re = a1_re - a2_re;
          d_im = a1_im - a2_im;
          b_re = b1_re + b2_re;
          b_im = b1_im + b2_im;

          m2_re = rnd(WinogradK2 * d_re, 14);
          m2_im = rnd(WinogradK2 * d_im, 14);
          m3_re = rnd(WinogradS1 * b_re, 14);
          m3_im = rnd(WinogradS1 * b_im, 14);
          m4_re = rnd(WinogradS12 * b1_re, 14);
          m4_im = rnd(WinogradS12 * b1_im, 14);
          m5_re = rnd(WinogradS1M2 * b2_re, 14);
          m5_im = rnd(WinogradS1M2 * b2_im, 14);

          centre_re = 4 * t_re[0] - all_re;
          centre_im = 4 * t_im[0] - all_im;
          p1_re = centre_re + m2_re;
          p1_im = centre_im + m2_im;
          p2_re = centre_re - m2_re;
          p2_im = centre_im - m2_im;
          q1_re = m3_re - m5_re;
          q1_im = m3_im - m5_im;
          q2_re = m4_re - m3_re;
          q2_im = m4_im - m3_im;

          y_re[0] = 4 * t_re[0] + 4 * all_re;
          y_im[0] = 4 * t_im[0] + 4 * all_im;
          y_re[1] = p1_re + q1_im;
          y_im[1] = p1_im - q1_re;
          y_re[4] = p1_re - q1_im;
          y_im[4] = p1_im + q1_re;
          y_re[2] = p2_re + q2_im;
          y_im[2] = p2_im - q2_re;
          y_re[3] = p2_re - q2_im;
          y_im[3] = p2_im + q2_re;
        end
        default: begin
          for (int m = 0; m < 4; m++) begin
            u_re[m] = t_re[m] + t_re[m+4];
            u_im[m] = t_im[m] + t_im[m+4];
            v_re[m] = t_re[m] - t_re[m+4];
            v_im[m] = t_im[m] - t_im[m+4];
          end

          // rotations by W8, W8^2 and W8^3
          x = v_re[1];
          y = v_im[1];
          v_re[1] = rnd(RotationK * (x + y), 16);
          v_im[1] = rnd(RotationK * (y - x), 16);
          x = v_re[2];
          y = v_im[2];
          v_re[2] = y;
          v_im[2] = -x;
          x = v_re[3];
          y = v_im[3];
          v_re[3] = rnd(RotationK * (y - x), 16);
          v_im[3] = rnd(-RotationK * (x + y), 16);

          dft4(u_re, u_im, even_re, even_im);
          dft4(v_re, v_im, odd_re, odd_im);
          for (int q = 0; q < 4; q++) begin
            y_re[2*q]   = even_re[q];
            y_im[2*q]   = even_im[q];
            y_re[2*q+1] = odd_re[q];
            y_im[2*q+1] = odd_im[q];
          end
        end
      endcase
    endfunction

    // store rounding h
    static function int store_shift(int radix, int unsigned mode);
      bit unscaled;
      unscaled = (mode == ModeUnscaled);
      case (radix)
        8: return unscaled ? 0 : 2;
        4: return unscaled ? 0 : 1;
        3: return unscaled ? 1 : 2;
        5: return unscaled ? 2 : 3;
        default: return 0;
      endcase
    endfunction

    // exponent gain g
    static function int gain_of(int radix, int unsigned mode);
      if (mode == ModeUnscaled) return 0;
      case (radix)
        8: return 2;
        4, 3, 5: return 1;
        default: return 0;
      endcase
    endfunction

    // twiddle of a group's table
    function void twiddle(int group, int index, output longint c, output longint d);
      case (group)
        0: begin
          c = twiddle_re[index];
          d = twiddle_im[index];
        end
        1: begin
          c = twiddle3_re[index];
          d = twiddle3_im[index];
        end
        default: begin
          c = twiddle5_re[index];
          d = twiddle5_im[index];
        end
      endcase
    endfunction

    static function int table_points(int group);
      case (group)
        0: return TwiddlePoints;
        1: return Table3Points;
        default: return Table5Points;
      endcase
    endfunction

    // radix list of one group
    static function void group_radices(ppl_ref_desc fields, int group, ref int radices[$]);
      radices.delete();
      case (group)
        0: begin
          if (fields.p2 % 3 == 1) radices.push_back(2);
          if (fields.p2 % 3 == 2) radices.push_back(4);
          for (int p = 0; p < fields.p2 / 3; p++) radices.push_back(8);
        end
        1: for (int p = 0; p < fields.p3; p++) radices.push_back(3);
        default: for (int p = 0; p < fields.p5; p++) radices.push_back(5);
      endcase
    endfunction

    static function int reverse_digits(int t, int radices[$], int size);
      int remaining;
      int span;
      int reversed;
      remaining = t;
      span = 1;
      reversed = 0;
      foreach (radices[p]) begin
        span *= radices[p];
        reversed += (remaining % radices[p]) * (size / span);
        remaining /= radices[p];
      end
      return reversed;
    endfunction

    // inverse of (size / group_size) modulo group_size, 0 for a group of one point
    static function int map_factor(int size, int group_size);
      int cofactor;
      if (group_size == 1) return 0;
      cofactor = (size / group_size) % group_size;
      for (int c = 1; c < group_size; c++) begin
        if ((cofactor * c) % group_size == 1) return c;
      end
      $fatal(1, "ppl_ref_model: %0d has no inverse modulo %0d", cofactor, group_size);
      return 0;
    endfunction

    // The search stops at 5 without testing it, because a shift of 5 brings every 20-bit
    // word and its negation within 16 bits.
    protected static function int output_shift(longint high, longint low);
      int shift;
      for (shift = MinOutputShift; shift < MaxOutputShift; shift++) begin
        if (sh(high, shift) <= SampleHigh && sh(low, shift) >= SampleLow) break;
      end
      return shift;
    endfunction

    // the arithmetic of a job that passed its checks
    protected function void transform(ppl_ref_desc fields, bit [31:0] samples[],
                                      ppl_ref_result result);
      int size;
      int group_size[NumGroups];
      int group_stride[NumGroups];
      int group_factor[NumGroups];
      int radices[$];
      int unreverse[NumGroups][];
      int pass_group[$];
      int pass_radix[$];
      int pass_reach[$];
      int pass_span[$];
      int span;
      longint a_re[], a_im[], b_re[], b_im[];
      longint unsigned peak;
      int exponent;
      int shift;
      int store;
      int gain;
      int group;
      int radix;
      int reach;
      int stride;
      int points;
      int twiddle_step;
      int index;
      int position;
      longint t_re[8], t_im[8], y_re[8], y_im[8];
      longint operand_re, operand_im;
      longint c, d;
      longint q_words[];
      longint high, low;
      longint out_i, out_q;
      int unsigned largest;

      group_size[0] = 1 << fields.p2;
      group_size[1] = 3 ** fields.p3;
      group_size[2] = 5 ** fields.p5;
      size = group_size[0] * group_size[1] * group_size[2];
      group_stride[0] = 1;
      group_stride[1] = group_size[0];
      group_stride[2] = group_size[0] * group_size[1];
      sat_events = 0;

      // pass list and digit reversal per group
      for (int g = 0; g < NumGroups; g++) begin
        group_factor[g] = map_factor(size, group_size[g]);
        group_radices(fields, g, radices);
        span = 1;
        foreach (radices[q]) begin
          pass_group.push_back(g);
          pass_radix.push_back(radices[q]);
          pass_reach.push_back(span);
          span *= radices[q];
          pass_span.push_back(span);
        end
        unreverse[g] = new[group_size[g]];
        for (int t = 0; t < group_size[g]; t++) begin
          unreverse[g][reverse_digits(t, radices, group_size[g])] = t;
        end
      end

      // good-thomas input map
      a_re = new[size];
      a_im = new[size];
      b_re = new[size];
      b_im = new[size];
      for (int n = 0; n < size; n++) begin
        index = 0;
        for (int g = 0; g < NumGroups; g++) begin
          position = int'((longint'(n) * group_factor[g]) % longint'(group_size[g]));
          index += group_stride[g] * unreverse[g][position];
        end
        a_re[index] = to_signed16(samples[n][15:0]);
        a_im[index] = to_signed16(samples[n][31:16]);
        if (fields.inverse) a_im[index] = -a_im[index];
      end
      peak = 0;
      for (int t = 0; t < size; t++) peak |= mag(a_re[t]) | mag(a_im[t]);
      exponent = 0;

      // passes
      foreach (pass_radix[p]) begin
        group = pass_group[p];
        radix = pass_radix[p];
        reach = pass_reach[p];
        span = pass_span[p];
        stride = group_stride[group];
        points = table_points(group);
        twiddle_step = points / span;
        store = store_shift(radix, fields.mode);
        gain = gain_of(radix, fields.mode);
        case (fields.mode)
          ModeDynamic: begin
            shift = bits(peak);
            shift = (shift <= 17) ? shift - 17 : shift - 16;
          end
          ModeFixed: shift = int'(fields.pass_shift[3*p+:3]);
          default:   shift = 0;
        endcase

        peak = 0;
        for (
            int high_index = 0; high_index < size / (stride * group_size[group]); high_index++
        ) begin
          for (int low_index = 0; low_index < stride; low_index++) begin
            for (int block = 0; block < group_size[group]; block += span) begin
              for (int j = 0; j < reach; j++) begin
                for (int m = 0; m < radix; m++) begin
                  index = low_index + stride * (block + m * reach + j + group_size[group] * high_index);
                  operand_re = sat(sh(a_re[index], shift), OperandBits);
                  operand_im = sat(sh(a_im[index], shift), OperandBits);
                  twiddle(group, (m * j * twiddle_step) % points, c, d);
                  t_re[m] = rnd(operand_re * c - operand_im * d, TwiddleFracBits);
                  t_im[m] = rnd(operand_re * d + operand_im * c, TwiddleFracBits);
                end

                kernel(radix, t_re, t_im, y_re, y_im);

                for (int k = 0; k < radix; k++) begin
                  index = low_index + stride * (block + k * reach + j + group_size[group] * high_index);
                  b_re[index] = sat(rnd(y_re[k], store), WordBits);
                  b_im[index] = sat(rnd(y_im[k], store), WordBits);
                  peak |= mag(b_re[index]) | mag(b_im[index]);
                end
              end
            end
          end
        end

        exponent += shift + gain;
        a_re = b_re;
        a_im = b_im;
        b_re = new[size];
        b_im = new[size];
      end

      // q negated exactly for an inverse job
      q_words = new[size];
      high = a_re[0];
      low = a_re[0];
      for (int t = 0; t < size; t++) begin
        q_words[t] = fields.inverse ? -a_im[t] : a_im[t];
        if (a_re[t] > high) high = a_re[t];
        if (a_re[t] < low) low = a_re[t];
        if (q_words[t] > high) high = q_words[t];
        if (q_words[t] < low) low = q_words[t];
      end

      // output shift
      case (fields.mode)
        ModeDynamic: shift = output_shift(high, low);
        ModeFixed:   shift = int'(fields.out_shift);
        default:     shift = 0;
      endcase

      // conversion in natural order through the crt map
      result.out = new[size];
      largest = 0;
      for (int k = 0; k < size; k++) begin
        index = k % group_size[0] + group_stride[1] * (k % group_size[1]) +
            group_stride[2] * (k % group_size[2]);
        out_i = sat(sh(a_re[index], shift), SampleBits);
        out_q = sat(sh(q_words[index], shift), SampleBits);
        result.out[k] = {out_q[15:0], out_i[15:0]};
        if (magnitude(out_i) > largest) largest = magnitude(out_i);
        if (magnitude(out_q) > largest) largest = magnitude(out_q);
      end

      result.exponent = exponent + shift;
      result.peak = largest;
      result.sat_count = (sat_events > SatCountMax) ? SatCountMax : sat_events;
    endfunction
  endclass

endpackage
/* verilator lint_on UNUSEDPARAM */
/* verilator lint_on UNUSEDSIGNAL */
/* verilator lint_on DECLFILENAME */
