package buffers_ref_pkg;

  import ppl_pkg::*;

  // radix r_p of pass p for N = 2^log2n
  function automatic int radix(int log2n, int p);
    if (p > 0) begin
      return 8;
    end
    case (log2n % 3)
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  function automatic int num_passes(int log2n);
    return (log2n + 2) / 3;
  endfunction

  // digit reversal rev(t) = sum of d_p * N / L_p
  function automatic int reverse(int log2n, int t);
    int n = 1 << log2n;
    int span = 1;
    int rest = t;
    int result = 0;
    for (int p = 0; p < num_passes(log2n); p++) begin
      int r = radix(log2n, p);
      int digit = rest % r;
      rest = rest / r;
      span = span * r;
      result += digit * (n / span);
    end
    return result;
  endfunction

  // bank = (8 / r_0 * d_0 + d_1 + ... + d_(P-1)) mod 8, offset = t / 8
  function automatic void bank_place(int log2n, int t, output int bank, output int offset);
    int rest = t;
    int sum = 0;
    for (int p = 0; p < num_passes(log2n); p++) begin
      int r = radix(log2n, p);
      int digit = rest % r;
      rest = rest / r;
      sum += (p == 0) ? digit * (8 / r) : digit;
    end
    bank   = sum % 8;
    offset = t / 8;
  endfunction

  function automatic int mag(int value);
    return (value < 0) ? -value - 1 : value;
  endfunction

  function automatic int bit_length(int value);
    int b = 0;
    while (value > 0) begin
      b++;
      value = value / 2;
    end
    return b;
  endfunction

  // v / 2^k rounded to nearest, ties to even
  function automatic longint round_even(longint value, int k);
    longint scale;
    longint floor_q;
    longint remainder;
    if (k == 0) begin
      return value;
    end
    scale   = longint'(1) << k;
    floor_q = value / scale;
    if (value % scale != 0 && value < 0) begin
      floor_q = floor_q - 1;
    end
    remainder = value - floor_q * scale;
    if (2 * remainder > scale) begin
      return floor_q + 1;
    end
    if (2 * remainder == scale && (floor_q % 2 != 0)) begin
      return floor_q + 1;
    end
    return floor_q;
  endfunction

  function automatic longint shift(longint value, int s);
    if (s > 0) begin
      return round_even(value, s);
    end
    return value * (longint'(1) << (-s));
  endfunction

  function automatic int saturate16(longint value, ref int events);
    if (value > 32767) begin
      events++;
      return 32767;
    end
    if (value < -32768) begin
      events++;
      return -32768;
    end
    return int'(value);
  endfunction

  // smallest s from -15 to 5 with which neither end of the output range clamps
  function automatic int output_shift(ppl_mode_e mode, longint high, longint low, int out_shift);
    if (mode == ModeFixed) begin
      return out_shift;
    end
    if (mode == ModeUnscaled) begin
      return 0;
    end
    for (int s = -15; s < 5; s++) begin
      if (shift(high, s) <= 32767 && shift(low, s) >= -32768) begin
        return s;
      end
    end
    return 5;
  endfunction

endpackage
