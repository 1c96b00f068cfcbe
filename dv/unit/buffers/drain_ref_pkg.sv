package drain_ref_pkg;

  import ppl_pkg::*;

  typedef struct {
    int p2;
    int p3;
    int p5;
    int n;
  } size_t;

  localparam int MaxPrecoding = 3240;

  function automatic int power(int base, int exponent);
    int result = 1;
    for (int step = 0; step < exponent; step++) begin
      result *= base;
    end
    return result;
  endfunction

  // OFDM sizes 128 to 4096 and precoding sizes 12 * 2^a * 3^b * 5^c up to 3240
  function automatic void legal_sizes(ref size_t sizes[$]);
    sizes.delete();
    for (int p2 = 0; p2 < 16; p2++) begin
      for (int p3 = 0; p3 < 8; p3++) begin
        for (int p5 = 0; p5 < 4; p5++) begin
          longint n = longint'(power(2, p2)) * power(3, p3) * power(5, p5);
          bit ofdm = p2 >= 7 && p2 <= 12 && p3 == 0 && p5 == 0;
          bit precoding = p2 >= 2 && p3 >= 1 && n <= MaxPrecoding;
          if (ofdm || precoding) begin
            sizes.push_back('{p2: p2, p3: p3, p5: p5, n: int'(n)});
          end
        end
      end
    end
  endfunction

  function automatic size_t size_of(int n);
    size_t size;
    int rest = n;
    size = '{p2: 0, p3: 0, p5: 0, n: n};
    while (rest % 2 == 0) begin
      size.p2++;
      rest /= 2;
    end
    while (rest % 3 == 0) begin
      size.p3++;
      rest /= 3;
    end
    while (rest % 5 == 0) begin
      size.p5++;
      rest /= 5;
    end
    return size;
  endfunction

  function automatic int digit_sum(int value, int base);
    int sum = 0;
    while (value > 0) begin
      sum += value % base;
      value /= base;
    end
    return sum;
  endfunction

  // bank = (8 / r_0 * d_0 + radix-8 digits of t2 + base-3 digits of t3 + base-5 digits of t5) mod 8
  function automatic void bank_place(size_t size, int t, output int bank, output int offset);
    int n2 = power(2, size.p2);
    int n3 = power(3, size.p3);
    int t2 = t % n2;
    int t3 = (t / n2) % n3;
    int t5 = t / (n2 * n3);
    int first = (size.p2 % 3 == 0) ? 8 : power(2, size.p2 % 3);
    int sum = (8 / first) * (t2 % first) + digit_sum(t2 / first, 8);
    sum += digit_sum(t3, 3) + digit_sum(t5, 5);
    bank   = sum % 8;
    offset = t / 8;
  endfunction

  // Chinese remainder map of output sample k
  function automatic int output_index(size_t size, int k);
    int n2 = power(2, size.p2);
    int n3 = power(3, size.p3);
    int n5 = power(5, size.p5);
    return (k % n2) + n2 * (k % n3) + n2 * n3 * (k % n5);
  endfunction

  function automatic int mag(int value);
    return (value < 0) ? -value - 1 : value;
  endfunction

  // value / 2^k to nearest, ties to the even integer
  function automatic longint round_even(longint value, int k);
    longint scale;
    longint low;
    longint remainder;
    if (k == 0) begin
      return value;
    end
    scale = longint'(1) << k;
    low   = value / scale;
    if (value % scale != 0 && value < 0) begin
      low--;
    end
    remainder = value - low * scale;
    if (2 * remainder > scale || (2 * remainder == scale && low % 2 != 0)) begin
      return low + 1;
    end
    return low;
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

  // smallest s from -15 to 5 with which neither end of the range clamps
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
