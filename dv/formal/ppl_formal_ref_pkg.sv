package ppl_formal_ref_pkg;

  import ppl_pkg::*;

  localparam int unsigned MaxGroupPasses = 6;

  function automatic int unsigned power(int unsigned base, int unsigned exponent);
    int unsigned result = 1;
    for (int unsigned step = 0; step < exponent; step++) begin
      result = result * base;
    end
    return result;
  endfunction

  // group sizes
  function automatic int unsigned group_size(int unsigned group, int unsigned p2, int unsigned p3,
                                             int unsigned p5);
    unique case (group)
      2: return power(2, p2);
      3: return power(3, p3);
      default: return power(5, p5);
    endcase
  endfunction

  function automatic int unsigned size_of(int unsigned p2, int unsigned p3, int unsigned p5);
    return power(2, p2) * power(3, p3) * power(5, p5);
  endfunction

  // radix lists
  function automatic int unsigned group_passes(int unsigned group, int unsigned p2, int unsigned p3,
                                               int unsigned p5);
    unique case (group)
      2: return (p2 + 2) / 3;
      3: return p3;
      default: return p5;
    endcase
  endfunction

  function automatic int unsigned group_radix(int unsigned group, int unsigned p2,
                                              int unsigned position);
    if (group == 3) begin
      return 3;
    end else if (group == 5) begin
      return 5;
    end else if (position > 0) begin
      return 8;
    end
    unique case (p2 % 3)
      1: return 2;
      2: return 4;
      default: return 8;
    endcase
  endfunction

  // group of pass p in the job's pass list
  function automatic int unsigned pass_group(int unsigned p2, int unsigned p3, int unsigned p5,
                                             int unsigned pass);
    int unsigned twos = group_passes(2, p2, p3, p5);
    if (pass < twos) begin
      return 2;
    end else if (pass < twos + p3) begin
      return 3;
    end
    return 5;
  endfunction

  // position of pass p inside its group
  function automatic int unsigned pass_position(int unsigned p2, int unsigned p3, int unsigned p5,
                                                int unsigned pass);
    int unsigned twos = group_passes(2, p2, p3, p5);
    if (pass < twos) begin
      return pass;
    end else if (pass < twos + p3) begin
      return pass - twos;
    end
    return pass - twos - p3;
  endfunction

  // G = L_(q-1), the distance between legs inside the group
  function automatic int unsigned leg_span(int unsigned group, int unsigned p2,
                                           int unsigned position);
    int unsigned span = 1;
    for (int unsigned step = 0; step < MaxGroupPasses; step++) begin
      if (step < position) begin
        span = span * group_radix(group, p2, step);
      end
    end
    return span;
  endfunction

  // S, the storage stride of a group
  function automatic int unsigned group_stride(int unsigned group, int unsigned p2, int unsigned p3,
                                               int unsigned p5);
    unique case (group)
      2: return 1;
      3: return group_size(2, p2, p3, p5);
      default: return group_size(2, p2, p3, p5) * group_size(3, p2, p3, p5);
    endcase
  endfunction

  // digit q of t_g, the leg a storage index takes in pass p
  function automatic int unsigned leg_of(int unsigned p2, int unsigned p3, int unsigned p5,
                                         int unsigned pass, int unsigned index);
    int unsigned group = pass_group(p2, p3, p5, pass);
    int unsigned position = pass_position(p2, p3, p5, pass);
    int unsigned local_index = (index / group_stride(
        group, p2, p3, p5
    )) % group_size(
        group, p2, p3, p5
    );
    return (local_index / leg_span(group, p2, position)) % group_radix(group, p2, position);
  endfunction

  function automatic int unsigned num_passes(int unsigned p2, int unsigned p3, int unsigned p5);
    return group_passes(2, p2, p3, p5) + p3 + p5;
  endfunction

  // lane groups the address generator issues in one pass
  function automatic int unsigned pass_groups(int unsigned p2, int unsigned p3, int unsigned p5,
                                              int unsigned pass);
    int unsigned size = size_of(p2, p3, p5);
    unique case (pass_group(
        p2, p3, p5, pass
    ))
      2: return (size + 7) / 8;
      3: return size / 6;
      default: return size / 5;
    endcase
  endfunction

  // rev_g(t) = sum of d_p * N_g / L_p
  function automatic int unsigned reverse(int unsigned group, int unsigned p2, int unsigned p3,
                                          int unsigned p5, int unsigned value);
    int unsigned size = group_size(group, p2, p3, p5);
    int unsigned span = 1;
    int unsigned rest = value;
    int unsigned result = 0;
    for (int unsigned position = 0; position < MaxGroupPasses; position++) begin
      if (position < group_passes(group, p2, p3, p5)) begin
        int unsigned radix = group_radix(group, p2, position);
        span   = span * radix;
        result = result + (rest % radix) * (size / span);
        rest   = rest / radix;
      end
    end
    return result;
  endfunction

  // rev_g^-1 reads the digits of the reversed value from the last pass down
  function automatic int unsigned unreverse(int unsigned group, int unsigned p2, int unsigned p3,
                                            int unsigned p5, int unsigned value);
    int unsigned passes = group_passes(group, p2, p3, p5);
    int unsigned digits[MaxGroupPasses];
    int unsigned rest = value;
    int unsigned span = 1;
    int unsigned result = 0;
    for (int unsigned step = 0; step < MaxGroupPasses; step++) begin
      digits[step] = 0;
    end
    for (int unsigned step = 0; step < MaxGroupPasses; step++) begin
      if (step < passes) begin
        int unsigned radix = group_radix(group, p2, passes - 1 - step);
        digits[passes-1-step] = rest % radix;
        rest = rest / radix;
      end
    end
    for (int unsigned position = 0; position < MaxGroupPasses; position++) begin
      if (position < passes) begin
        result = result + digits[position] * span;
        span   = span * group_radix(group, p2, position);
      end
    end
    return result;
  endfunction

  // c_g, the inverse of N / N_g modulo N_g
  function automatic int unsigned crt_factor(int unsigned group, int unsigned p2, int unsigned p3,
                                             int unsigned p5);
    int unsigned modulus = group_size(group, p2, p3, p5);
    int unsigned cofactor = size_of(p2, p3, p5) / modulus;
    if (modulus == 1) begin
      return 0;
    end
    for (int unsigned candidate = 1; candidate < modulus; candidate++) begin
      if ((cofactor * candidate) % modulus == 1) begin
        return candidate;
      end
    end
    return 0;
  endfunction

  // storage index of group indices
  function automatic int unsigned storage_index(int unsigned p2, int unsigned p3, int unsigned p5,
                                                int unsigned t2, int unsigned t3, int unsigned t5);
    int unsigned n2 = group_size(2, p2, p3, p5);
    int unsigned n3 = group_size(3, p2, p3, p5);
    return t2 + n2 * t3 + n2 * n3 * t5;
  endfunction

  // sum of the base-3 digits of t3 and the base-5 digits of t5, mod 8
  function automatic int unsigned odd_sum(int unsigned p2, int unsigned p3, int unsigned p5,
                                          int unsigned index);
    int unsigned n2 = group_size(2, p2, p3, p5);
    int unsigned n3 = group_size(3, p2, p3, p5);
    int unsigned t3 = (index / n2) % n3;
    int unsigned t5 = index / (n2 * n3);
    int unsigned sum = 0;
    for (int unsigned digit = 0; digit < MaxDigits3; digit++) begin
      if (digit < p3) begin
        sum = sum + t3 % 3;
        t3  = t3 / 3;
      end
    end
    for (int unsigned digit = 0; digit < MaxDigits5; digit++) begin
      if (digit < p5) begin
        sum = sum + t5 % 5;
        t5  = t5 / 5;
      end
    end
    return sum % 8;
  endfunction

  // bank = (8 / r_0 * d_0 + radix-8 digits of t2 + odd sum) mod 8
  function automatic int unsigned bank_of(int unsigned p2, int unsigned p3, int unsigned p5,
                                          int unsigned index);
    int unsigned rest = index % group_size(2, p2, p3, p5);
    int unsigned sum = odd_sum(p2, p3, p5, index);
    for (int unsigned position = 0; position < MaxGroupPasses; position++) begin
      if (position < group_passes(2, p2, p3, p5)) begin
        int unsigned radix = group_radix(2, p2, position);
        sum  = sum + (rest % radix) * ((position == 0) ? 8 / radix : 1);
        rest = rest / radix;
      end
    end
    return sum % 8;
  endfunction

  // load, sample n to its storage index
  function automatic int unsigned load_index(int unsigned p2, int unsigned p3, int unsigned p5,
                                             int unsigned sample);
    int unsigned t2 = unreverse(
        2, p2, p3, p5, (sample * crt_factor(2, p2, p3, p5)) % group_size(2, p2, p3, p5)
    );
    int unsigned t3 = unreverse(
        3, p2, p3, p5, (sample * crt_factor(3, p2, p3, p5)) % group_size(3, p2, p3, p5)
    );
    int unsigned t5 = unreverse(
        5, p2, p3, p5, (sample * crt_factor(5, p2, p3, p5)) % group_size(5, p2, p3, p5)
    );
    return storage_index(p2, p3, p5, t2, t3, t5);
  endfunction

  // drain, output k to its storage index
  function automatic int unsigned drain_index(int unsigned p2, int unsigned p3, int unsigned p5,
                                              int unsigned sample);
    int unsigned t2 = sample % group_size(2, p2, p3, p5);
    int unsigned t3 = sample % group_size(3, p2, p3, p5);
    int unsigned t5 = sample % group_size(5, p2, p3, p5);
    return storage_index(p2, p3, p5, t2, t3, t5);
  endfunction

  // a dynamic job of the given size, the exponents fill only the low bits of the job fields
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic ppl_job_t job_of(int unsigned p2, int unsigned p3, int unsigned p5);
    ppl_job_t job = '0;
    job.p2 = 4'(p2);
    job.p3 = 3'(p3);
    job.p5 = 2'(p5);
    job.mode = ModeDynamic;
    job.src_stride = StrideWidth'(1);
    job.dst_stride = StrideWidth'(1);
    return job;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
