module ppl_job_queue_check
  import ppl_pkg::*;
(
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                           valid_i,
    // reserved descriptor bits are ignored by definition
    /* verilator lint_off UNUSEDSIGNAL */
    input ppl_desc_t                      desc_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                           fetch_error_i,
    input logic      [RingIndexWidth-1:0] desc_index_i,
    input logic      [      SeqWidth-1:0] seq_i,

    output logic     valid_o,
    output ppl_job_t job_o,
    output logic     busy_o
);

  localparam int unsigned SpanSizeWidth = MaxLog2N;
  localparam int unsigned HalfWidth = SpanSizeWidth / 2;
  localparam int unsigned PartialWidth = HalfWidth + StrideWidth;
  localparam int unsigned SpanWidth = SpanSizeWidth + StrideWidth;
  localparam int unsigned EndWidth = AddrWidth + 1;
  localparam int unsigned MaxPrecodingSize = 3240;
  localparam int unsigned FactorIndexWidth = 5;
  localparam int unsigned NumFactors = 1 << FactorIndexWidth;
  localparam int unsigned PassShiftWidth = 3;
  localparam int unsigned NumPassShifts = 8;
  localparam int unsigned PassCountWidth = 4;
  localparam int unsigned AlignWidth = 4;
  localparam int unsigned DescAddrWidth = $bits(desc_i.src_addr);
  localparam int unsigned MinOfdmLog2 = 7;
  localparam int unsigned MinPrecodingP2 = 2;

  typedef logic [$bits(desc_i.p2)-1:0] p2_t;
  typedef logic [PassCountWidth-1:0] pass_count_t;
  typedef logic [NumFactors-1:0][MaxLog2N-1:0] odd_table_t;
  typedef logic [NumFactors-1:0][$bits(p2_t)-1:0] limit_table_t;
  typedef logic [NumFactors-1:0][PassCountWidth-1:0] pass_table_t;

  // 3^p3 * 5^p5 - 1 for every exponent pair, index {p3, p5}
  function automatic odd_table_t odd_part_table();
    odd_table_t table_value;
    for (int p3 = 0; p3 < 8; p3++) begin
      for (int p5 = 0; p5 < 4; p5++) begin
        longint odd = 1;
        for (int k = 0; k < p3; k++) begin
          odd = odd * 3;
        end
        for (int k = 0; k < p5; k++) begin
          odd = odd * 5;
        end
        table_value[p3*4+p5] = (odd <= longint'(MaxN)) ? MaxLog2N'(odd - 1) : '0;
      end
    end
    return table_value;
  endfunction

  // largest p2 that keeps a precoding size within the limit, zero when none fits
  function automatic limit_table_t p2_limit_table();
    limit_table_t table_value;
    for (int p3 = 0; p3 < 8; p3++) begin
      for (int p5 = 0; p5 < 4; p5++) begin
        longint odd = 1;
        for (int k = 0; k < p3; k++) begin
          odd = odd * 3;
        end
        for (int k = 0; k < p5; k++) begin
          odd = odd * 5;
        end
        table_value[p3*4+p5] = '0;
        for (int p2 = 0; p2 < (1 << $bits(p2_t)); p2++) begin
          if ((odd << p2) <= longint'(MaxPrecodingSize)) begin
            table_value[p3*4+p5] = p2_t'(p2);
          end
        end
      end
    end
    return table_value;
  endfunction

  // passes of the 3- and 5-groups, p3 + p5 for index {p3, p5}
  function automatic pass_table_t odd_pass_table();
    pass_table_t table_value;
    for (int p3 = 0; p3 < 8; p3++) begin
      for (int p5 = 0; p5 < 4; p5++) begin
        table_value[p3*4+p5] = PassCountWidth'(p3 + p5);
      end
    end
    return table_value;
  endfunction

  localparam odd_table_t OddMinusOne = odd_part_table();
  localparam limit_table_t P2Limit = p2_limit_table();
  localparam pass_table_t OddPasses = odd_pass_table();

  // stage 1: size, mode, stride and alignment
  logic                               s1_valid_q;
  ppl_job_t                           s1_job_q;
  logic                               s1_fetch_bad_q;
  logic                               s1_size_bad_q;
  logic                               s1_mode_bad_q;
  logic                               s1_reserved_bad_q;
  logic                               s1_stride_bad_q;
  logic                               s1_align_bad_q;
  logic                               s1_high_bad_q;
  pass_count_t                        s1_passes_q;
  logic        [   SpanSizeWidth-1:0] s1_n_minus_one_q;
  logic        [   NumPassShifts-1:0] s1_shift_used_q;

  logic        [FactorIndexWidth-1:0] factor_index;
  logic                               ofdm_size;
  logic                               precoding_size;
  pass_count_t                        p2_passes;
  logic        [   SpanSizeWidth-1:0] odd_shifted;
  logic        [   SpanSizeWidth-1:0] low_ones;
  logic        [   NumPassShifts-1:0] shift_used;

  assign factor_index = {desc_i.p3, desc_i.p5};
  assign ofdm_size = (desc_i.p2 >= p2_t'(MinOfdmLog2)) && (desc_i.p2 <= p2_t'(MaxLog2N)) &&
      (desc_i.p3 == '0) && (desc_i.p5 == '0);
  assign precoding_size = (desc_i.p2 >= p2_t'(MinPrecodingP2)) && (desc_i.p3 != '0) &&
      (desc_i.p2 <= P2Limit[factor_index]);

  always_comb begin
    unique case (desc_i.p2)
      p2_t'(0): p2_passes = pass_count_t'(0);
      p2_t'(1), p2_t'(2), p2_t'(3): p2_passes = pass_count_t'(1);
      p2_t'(4), p2_t'(5), p2_t'(6): p2_passes = pass_count_t'(2);
      p2_t'(7), p2_t'(8), p2_t'(9): p2_passes = pass_count_t'(3);
      p2_t'(10), p2_t'(11), p2_t'(12): p2_passes = pass_count_t'(4);
      default: p2_passes = pass_count_t'(5);
    endcase
  end

  // N - 1 = ((odd - 1) << p2) | (2^p2 - 1), so no adder is needed
  assign odd_shifted = OddMinusOne[factor_index] << desc_i.p2;
  assign low_ones = ~({SpanSizeWidth{1'b1}} << desc_i.p2);

  always_comb begin
    for (int p = 0; p < NumPassShifts; p++) begin
      shift_used[p] = (desc_i.schedule[PassShiftWidth*p+:PassShiftWidth] != '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
    end else begin
      s1_valid_q <= valid_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_job_q <= '0;
      s1_fetch_bad_q <= 1'b0;
      s1_size_bad_q <= 1'b0;
      s1_mode_bad_q <= 1'b0;
      s1_reserved_bad_q <= 1'b0;
      s1_stride_bad_q <= 1'b0;
      s1_align_bad_q <= 1'b0;
      s1_high_bad_q <= 1'b0;
      s1_passes_q <= '0;
      s1_n_minus_one_q <= '0;
      s1_shift_used_q <= '0;
    end else if (valid_i) begin
      s1_job_q.seq <= seq_i;
      s1_job_q.desc_index <= desc_index_i;
      // the contents of a descriptor with an error beat are unknown, so its tag is not kept
      s1_job_q.tag <= fetch_error_i ? '0 : desc_i.tag;
      s1_job_q.p2 <= desc_i.p2;
      s1_job_q.p3 <= desc_i.p3;
      s1_job_q.p5 <= desc_i.p5;
      s1_job_q.inverse <= desc_i.inverse;
      s1_job_q.mode <= desc_i.mode;
      s1_job_q.fence <= desc_i.fence;
      s1_job_q.src_addr <= desc_i.src_addr[AddrWidth-1:0];
      s1_job_q.dst_addr <= desc_i.dst_addr[AddrWidth-1:0];
      s1_job_q.src_stride <= desc_i.src_stride;
      s1_job_q.dst_stride <= desc_i.dst_stride;
      s1_job_q.schedule <= desc_i.schedule;
      s1_job_q.error <= ErrNone;

      s1_fetch_bad_q <= fetch_error_i;
      s1_size_bad_q <= !ofdm_size && !precoding_size;
      s1_mode_bad_q <= (desc_i.mode == ModeReserved);
      s1_reserved_bad_q <= (desc_i.mode == ModeFixed) && (desc_i.schedule_reserved != '0);
      s1_stride_bad_q <= (desc_i.src_stride == '0) || (desc_i.dst_stride == '0);
      s1_align_bad_q <= (desc_i.src_addr[AlignWidth-1:0] != '0) ||
          (desc_i.dst_addr[AlignWidth-1:0] != '0);
      s1_high_bad_q <= (desc_i.src_addr[DescAddrWidth-1:AddrWidth] != '0) ||
          (desc_i.dst_addr[DescAddrWidth-1:AddrWidth] != '0);
      s1_passes_q <= p2_passes + OddPasses[factor_index];
      s1_n_minus_one_q <= odd_shifted | low_ones;
      s1_shift_used_q <= shift_used;
    end
  end

  // stage 2: schedule check, span partial products
  logic                         s2_valid_q;
  ppl_job_t                     s2_job_q;
  ppl_err_e                     s2_error_q;
  logic                         s2_address_bad_q;
  logic     [ PartialWidth-1:0] s2_src_low_q;
  logic     [ PartialWidth-1:0] s2_src_high_q;
  logic     [ PartialWidth-1:0] s2_dst_low_q;
  logic     [ PartialWidth-1:0] s2_dst_high_q;

  logic     [NumPassShifts-1:0] passes_mask;
  logic                         schedule_bad;
  ppl_err_e                     s1_error;

  assign passes_mask = ~({NumPassShifts{1'b1}} << s1_passes_q);
  assign schedule_bad = (s1_job_q.mode == ModeFixed) &&
      (s1_reserved_bad_q || ((s1_shift_used_q & ~passes_mask) != '0));

  always_comb begin
    if (s1_fetch_bad_q) begin
      s1_error = ErrFetch;
    end else if (s1_size_bad_q) begin
      s1_error = ErrSize;
    end else if (s1_mode_bad_q) begin
      s1_error = ErrMode;
    end else if (schedule_bad) begin
      s1_error = ErrSchedule;
    end else if (s1_stride_bad_q) begin
      s1_error = ErrStride;
    end else begin
      s1_error = ErrNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_job_q <= '0;
      s2_error_q <= ErrNone;
      s2_address_bad_q <= 1'b0;
      s2_src_low_q <= '0;
      s2_src_high_q <= '0;
      s2_dst_low_q <= '0;
      s2_dst_high_q <= '0;
    end else if (s1_valid_q) begin
      s2_job_q <= s1_job_q;
      s2_error_q <= s1_error;
      s2_address_bad_q <= s1_align_bad_q || s1_high_bad_q;
      s2_src_low_q <= s1_n_minus_one_q[HalfWidth-1:0] * s1_job_q.src_stride;
      s2_src_high_q <= s1_n_minus_one_q[SpanSizeWidth-1:HalfWidth] * s1_job_q.src_stride;
      s2_dst_low_q <= s1_n_minus_one_q[HalfWidth-1:0] * s1_job_q.dst_stride;
      s2_dst_high_q <= s1_n_minus_one_q[SpanSizeWidth-1:HalfWidth] * s1_job_q.dst_stride;
    end
  end

  // stage 3: span in samples
  logic                     s3_valid_q;
  ppl_job_t                 s3_job_q;
  ppl_err_e                 s3_error_q;
  logic                     s3_address_bad_q;
  logic     [SpanWidth-1:0] s3_src_span_q;
  logic     [SpanWidth-1:0] s3_dst_span_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_job_q <= '0;
      s3_error_q <= ErrNone;
      s3_address_bad_q <= 1'b0;
      s3_src_span_q <= '0;
      s3_dst_span_q <= '0;
    end else if (s2_valid_q) begin
      s3_job_q <= s2_job_q;
      s3_error_q <= s2_error_q;
      s3_address_bad_q <= s2_address_bad_q;
      s3_src_span_q <= (SpanWidth'(s2_src_high_q) << HalfWidth) + SpanWidth'(s2_src_low_q);
      s3_dst_span_q <= (SpanWidth'(s2_dst_high_q) << HalfWidth) + SpanWidth'(s2_dst_low_q);
    end
  end

  // stage 4: end of span, final code
  logic                    s4_valid_q;
  ppl_job_t                s4_job_q;

  logic     [EndWidth-1:0] src_end;
  logic     [EndWidth-1:0] dst_end;
  logic                    span_bad;
  ppl_err_e                final_error;

  // both addresses are 16-byte aligned when this matters, so the last byte stays
  // below 2^40 exactly when start + 4 * span does
  assign src_end  = EndWidth'(s3_job_q.src_addr) + (EndWidth'(s3_src_span_q) << 2);
  assign dst_end  = EndWidth'(s3_job_q.dst_addr) + (EndWidth'(s3_dst_span_q) << 2);
  assign span_bad = src_end[AddrWidth] || dst_end[AddrWidth];

  always_comb begin
    if (s3_error_q != ErrNone) begin
      final_error = s3_error_q;
    end else if (s3_address_bad_q || span_bad) begin
      final_error = ErrAddress;
    end else begin
      final_error = ErrNone;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else begin
      s4_valid_q <= s3_valid_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s4_job_q <= '0;
    end else if (s3_valid_q) begin
      s4_job_q       <= s3_job_q;
      s4_job_q.error <= final_error;
    end
  end

  assign valid_o = s4_valid_q;
  assign job_o   = s4_job_q;
  assign busy_o  = s1_valid_q || s2_valid_q || s3_valid_q || s4_valid_q;

`ifndef SYNTHESIS
  a_pipeline_depth :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##4 valid_o);

  a_passes_fit :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      s1_valid_q && !s1_size_bad_q |-> s1_passes_q <= pass_count_t'(NumPassShifts));

  a_error_code_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> job_o.error inside {ErrNone, ErrSize, ErrMode, ErrSchedule, ErrStride,
      ErrAddress, ErrFetch});

  a_legal_job :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && job_o.error == ErrNone |-> job_o.mode != ModeReserved &&
      job_o.src_stride != '0 && job_o.dst_stride != '0 &&
      job_o.src_addr[AlignWidth-1:0] == '0 && job_o.dst_addr[AlignWidth-1:0] == '0);

  a_fetch_tag :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && job_o.error == ErrFetch |-> job_o.tag == '0);
`endif

endmodule
