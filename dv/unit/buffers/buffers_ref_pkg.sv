package buffers_ref_pkg;

  // radix r_p of pass p of the 2-group for N2 = 2^log2n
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

  function automatic int mag(int value);
    return (value < 0) ? -value - 1 : value;
  endfunction

  // sizes of every class, N = 2^p2 * 3^p3 * 5^p5
  typedef struct {
    int p2;
    int p3;
    int p5;
  } size_t;

  function automatic int power(int base, int exponent);
    int result = 1;
    for (int i = 0; i < exponent; i++) begin
      result *= base;
    end
    return result;
  endfunction

  function automatic int size_of(size_t size);
    return power(2, size.p2) * power(3, size.p3) * power(5, size.p5);
  endfunction

  function automatic void legal_sizes(ref size_t sizes[$]);
    sizes.delete();
    for (int p2 = 0; p2 <= 12; p2++) begin
      for (int p3 = 0; p3 <= 7; p3++) begin
        for (int p5 = 0; p5 <= 3; p5++) begin
          size_t size = '{p2: p2, p3: p3, p5: p5};
          bit ofdm = p2 >= 7 && p3 == 0 && p5 == 0;
          bit precoding = p2 >= 2 && p3 >= 1 && size_of(size) <= 3240;
          if (ofdm || precoding) begin
            sizes.push_back(size);
          end
        end
      end
    end
  endfunction

  // radix r_q of group g (2, 3 or 5) with exponent e
  function automatic int group_radix(int g, int exponent, int q);
    if (g != 2) begin
      return g;
    end
    return (q == 0) ? radix(exponent, 0) : 8;
  endfunction

  function automatic int group_passes(int g, int exponent);
    return (g == 2) ? (exponent + 2) / 3 : exponent;
  endfunction

  // rev_g(t) = sum of d_p * N_g / L_p
  function automatic int group_reverse(int g, int exponent, int t);
    int n = power(g, exponent);
    int span = 1;
    int rest = t;
    int result = 0;
    for (int q = 0; q < group_passes(g, exponent); q++) begin
      int r = group_radix(g, exponent, q);
      int digit = rest % r;
      rest = rest / r;
      span = span * r;
      result += digit * (n / span);
    end
    return result;
  endfunction

  function automatic int inverse_mod(int value, int modulus);
    if (modulus == 1) begin
      return 0;
    end
    for (int c = 1; c < modulus; c++) begin
      if ((value * c) % modulus == 1) begin
        return c;
      end
    end
    return -1;
  endfunction

  function automatic int digit_sum(int value, int base);
    int sum = 0;
    while (value > 0) begin
      sum += value % base;
      value = value / base;
    end
    return sum;
  endfunction

  // load map: A_0[t] holds sample sample_of[t], -1 where no sample lands
  function automatic void load_order(size_t size, ref int sample_of[]);
    int n = size_of(size);
    int groups[3] = '{2, 3, 5};
    int exponents[3] = '{size.p2, size.p3, size.p5};
    int points[3];
    int c[3];
    int unreverse[3][];
    sample_of = new[n];
    foreach (sample_of[t]) begin
      sample_of[t] = -1;
    end
    for (int g = 0; g < 3; g++) begin
      points[g] = power(groups[g], exponents[g]);
      c[g] = inverse_mod((n / points[g]) % points[g], points[g]);
      unreverse[g] = new[points[g]];
      for (int t = 0; t < points[g]; t++) begin
        unreverse[g][group_reverse(groups[g], exponents[g], t)] = t;
      end
    end
    for (int sample = 0; sample < n; sample ++) begin
      int t[3];
      int index;
      for (int g = 0; g < 3; g++) begin
        t[g] = unreverse[g][(sample*c[g])%points[g]];
      end
      index = t[0] + points[0] * t[1] + points[0] * points[1] * t[2];
      if (sample_of[index] >= 0) begin
        sample_of[index] = -2;
      end else begin
        sample_of[index] = sample;
      end
    end
  endfunction

  // bank = (8 / r_0 * d_0 + radix-8 digits of t2 + base-3 digits of t3 + base-5 digits of t5) mod 8
  function automatic void storage_place(size_t size, int t, output int bank, output int offset);
    int n2 = power(2, size.p2);
    int n3 = power(3, size.p3);
    int rest = t % n2;
    int sum = digit_sum((t / n2) % n3, 3) + digit_sum(t / (n2 * n3), 5);
    for (int q = 0; q < group_passes(2, size.p2); q++) begin
      int r = group_radix(2, size.p2, q);
      int digit = rest % r;
      rest = rest / r;
      sum += (q == 0) ? digit * (8 / r) : digit;
    end
    bank   = sum % 8;
    offset = t / 8;
  endfunction

endpackage
