package ppl_pkg;

  // configuration
  typedef struct packed {
    int unsigned addr_width;
    int unsigned data_width;
    int unsigned id_width;
    int unsigned lite_addr_width;
    int unsigned read_id;
    int unsigned write_id;
    int unsigned max_reads;
    int unsigned max_writes;
    int unsigned desc_prefetch;
    int unsigned load_contexts;
    int unsigned token_depth;
    int unsigned cpl_depth;
    int unsigned drain_contexts;
  } ppl_cfg_t;

  localparam ppl_cfg_t DefaultCfg = '{
      addr_width: 40,
      data_width: 128,
      id_width: 4,
      lite_addr_width: 12,
      read_id: 0,
      write_id: 0,
      max_reads: 8,
      max_writes: 8,
      desc_prefetch: 8,
      load_contexts: 2,
      token_depth: 8,
      cpl_depth: 2,
      drain_contexts: 8
  };

  // fixed formats
  localparam int unsigned SampleWidth = 16;
  localparam int unsigned WordWidth = 20;
  localparam int unsigned OperandWidth = 18;
  localparam int unsigned TwiddleWidth = 18;
  localparam int unsigned TwiddleFracBits = 16;
  localparam int unsigned PeakWidth = WordWidth - 1;
  localparam int unsigned ShiftWidth = 6;
  localparam int unsigned ExpWidth = 8;
  localparam int unsigned SatWidth = 16;
  localparam int unsigned MagWidth = 16;

  // sizes and storage
  localparam int unsigned MaxLog2N = 12;
  localparam int unsigned MaxN = 1 << MaxLog2N;
  localparam int unsigned IndexWidth = MaxLog2N;
  localparam int unsigned NumLanes = 8;
  localparam int unsigned NumBanks = 8;
  localparam int unsigned BankWidth = 3;
  localparam int unsigned BankDepth = MaxN / NumBanks;
  localparam int unsigned OffsetWidth = 9;
  localparam int unsigned NumBuffers = 4;
  localparam int unsigned BufferWidth = 2;
  localparam int unsigned BeatSamples = 4;
  localparam int unsigned MaxPasses = 8;
  localparam int unsigned PassWidth = 3;
  localparam int unsigned NumTwiddlePorts = 7;
  localparam int unsigned TwiddleIndexWidth = MaxLog2N;
  localparam int unsigned SizeWidth = MaxLog2N + 1;

  // odd factors of precoding sizes
  localparam int unsigned MaxDigits3 = 6;
  localparam int unsigned MaxDigits5 = 3;
  localparam int unsigned Digit3Width = 2;
  localparam int unsigned Digit5Width = 3;
  localparam int unsigned Group3Width = 10;
  localparam int unsigned Group5Width = 7;
  localparam int unsigned Table3Points = 729;
  localparam int unsigned Table5Points = 125;

  // size exponents of a job and plan fields derived from them
  localparam int unsigned P2Width = 4;
  localparam int unsigned P3Width = 3;
  localparam int unsigned P5Width = 2;
  localparam int unsigned FirstLog2Width = 2;
  localparam int unsigned OutputShiftWidth = 4;

  // job bookkeeping
  localparam int unsigned SeqWidth = 8;
  localparam int unsigned TagWidth = 16;
  localparam int unsigned RingIndexWidth = 16;
  localparam int unsigned RingLog2Width = 4;
  localparam int unsigned StrideWidth = 16;
  localparam int unsigned ScheduleWidth = 28;
  localparam int unsigned DmaTagWidth = 4;
  localparam int unsigned DmaBeatsWidth = 16;
  localparam int unsigned StrobeWidth = DefaultCfg.data_width / 8;

  localparam int unsigned AddrWidth = DefaultCfg.addr_width;
  localparam int unsigned DataWidth = DefaultCfg.data_width;
  localparam int unsigned IdWidth = DefaultCfg.id_width;
  localparam int unsigned LiteAddrWidth = DefaultCfg.lite_addr_width;
  localparam int unsigned LiteDataWidth = 32;

  // register map
  localparam logic [LiteAddrWidth-1:0] RegId = 12'h000;
  localparam logic [LiteAddrWidth-1:0] RegVersion = 12'h004;
  localparam logic [LiteAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [LiteAddrWidth-1:0] RegStatus = 12'h00C;
  localparam logic [LiteAddrWidth-1:0] RegDringBaseLo = 12'h010;
  localparam logic [LiteAddrWidth-1:0] RegDringBaseHi = 12'h014;
  localparam logic [LiteAddrWidth-1:0] RegDringSize = 12'h018;
  localparam logic [LiteAddrWidth-1:0] RegDringProd = 12'h01C;
  localparam logic [LiteAddrWidth-1:0] RegDringCons = 12'h020;
  localparam logic [LiteAddrWidth-1:0] RegCringBaseLo = 12'h030;
  localparam logic [LiteAddrWidth-1:0] RegCringBaseHi = 12'h034;
  localparam logic [LiteAddrWidth-1:0] RegCringSize = 12'h038;
  localparam logic [LiteAddrWidth-1:0] RegCringProd = 12'h03C;
  localparam logic [LiteAddrWidth-1:0] RegCringCons = 12'h040;
  localparam logic [LiteAddrWidth-1:0] RegIrqStatus = 12'h050;
  localparam logic [LiteAddrWidth-1:0] RegErrStatus = 12'h054;
  localparam logic [LiteAddrWidth-1:0] RegErrCount = 12'h058;

  localparam logic [31:0] IdValue = 32'h5050_4C46;
  localparam logic [31:0] VersionValue = 32'h0001_0000;

  // enumerations
  typedef enum logic [1:0] {
    ModeDynamic  = 2'd0,
    ModeFixed    = 2'd1,
    ModeUnscaled = 2'd2,
    ModeReserved = 2'd3
  } ppl_mode_e;

  typedef enum logic [3:0] {
    ErrNone         = 4'd0,
    ErrSize         = 4'd1,
    ErrMode         = 4'd2,
    ErrSchedule     = 4'd3,
    ErrStride       = 4'd4,
    ErrAddress      = 4'd5,
    ErrFetch        = 4'd6,
    ErrLoad         = 4'd7,
    ErrDrain        = 4'd8,
    ErrNotSupported = 4'd9
  } ppl_err_e;

  typedef enum logic [2:0] {
    Radix2 = 3'd0,
    Radix4 = 3'd1,
    Radix8 = 3'd2,
    Radix3 = 3'd3,
    Radix5 = 3'd4
  } ppl_radix_e;

  typedef enum logic [1:0] {
    Table4096 = 2'd0,
    Table729  = 2'd1,
    Table125  = 2'd2
  } ppl_table_e;

  // samples and words, I in the low half
  typedef struct packed {
    logic signed [SampleWidth-1:0] q;
    logic signed [SampleWidth-1:0] i;
  } ppl_sample_t;

  typedef struct packed {
    logic signed [WordWidth-1:0] q;
    logic signed [WordWidth-1:0] i;
  } ppl_word_t;

  typedef struct packed {
    logic signed [TwiddleWidth-1:0] im;
    logic signed [TwiddleWidth-1:0] re;
  } ppl_twiddle_t;

  // descriptor in memory, word 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved;
    logic [31-ScheduleWidth:0] schedule_reserved;
    logic [ScheduleWidth-1:0] schedule;
    logic [StrideWidth-1:0] dst_stride;
    logic [StrideWidth-1:0] src_stride;
    logic [63:0] dst_addr;
    logic [63:0] src_addr;
    logic [TagWidth-1:0] tag;
    logic fence;
    ppl_mode_e mode;
    logic inverse;
    logic [1:0] reserved_hi;
    logic [P5Width-1:0] p5;
    logic reserved_lo;
    logic [P3Width-1:0] p3;
    logic [P2Width-1:0] p2;
  } ppl_desc_t;

  // completion record in memory, word 0 in the low bits
  typedef struct packed {
    logic [31:0] reserved3;
    logic [SatWidth-1:0] sat_count;
    logic [MagWidth-1:0] peak;
    logic [RingIndexWidth-1:0] desc_index;
    logic [15-ExpWidth:0] reserved1;
    logic signed [ExpWidth-1:0] exponent;
    logic [TagWidth-1:0] tag;
    logic [7:0] reserved0;
    ppl_err_e error;
    logic [2:0] reserved_phase;
    logic phase;
  } ppl_cpl_t;

  // decoded job as it leaves the descriptor queue
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic [RingIndexWidth-1:0] desc_index;
    logic [TagWidth-1:0] tag;
    logic [P2Width-1:0] p2;
    logic [P3Width-1:0] p3;
    logic [P5Width-1:0] p5;
    logic inverse;
    ppl_mode_e mode;
    logic fence;
    logic [AddrWidth-1:0] src_addr;
    logic [AddrWidth-1:0] dst_addr;
    logic [StrideWidth-1:0] src_stride;
    logic [StrideWidth-1:0] dst_stride;
    logic [ScheduleWidth-1:0] schedule;
    ppl_err_e error;
  } ppl_job_t;

  // one pass of a plan
  // span_log2 and twiddle_shift describe passes of the 2-group, digit those of the
  // 3- and 5-groups. store_shift is the number of bits the store rounds away and gain
  // the growth of the exponent, which differ for the Winograd kernels.
  localparam int unsigned SpanLog2Width = 4;
  localparam int unsigned TwiddleShiftWidth = 4;
  localparam int unsigned PassDigitWidth = $clog2(MaxDigits3);
  localparam int unsigned StoreShiftWidth = 2;
  localparam int unsigned GainWidth = 2;
  localparam int unsigned FixedShiftWidth = 3;
  // the output shift of a fixed schedule sits above the pass shifts
  localparam int unsigned OutShiftLsb = 24;

  typedef struct packed {
    ppl_radix_e radix;
    logic [SpanLog2Width-1:0] span_log2;
    logic [TwiddleShiftWidth-1:0] twiddle_shift;
    logic [PassDigitWidth-1:0] digit;
    logic [StoreShiftWidth-1:0] store_shift;
    logic [GainWidth-1:0] gain;
    logic [FixedShiftWidth-1:0] fixed_shift;
  } ppl_pass_t;

  // per-size constants
  // c3 and c5 are held as base-3 and base-5 digits, least significant first. place3[i] is
  // the storage stride of 3-group digit i (N2 * 3^i), place5[i] that of 5-group digit i
  // (N2 * N3 * 5^i).
  // constants of one size, as the generated size table holds them
  typedef struct packed {
    logic [SizeWidth-1:0] size;
    logic [Group3Width-1:0] n3;
    logic [Group5Width-1:0] n5;
    logic [SizeWidth-1:0] n23;
    logic [IndexWidth-1:0] c2;
    logic [MaxDigits3-1:0][Digit3Width-1:0] c3;
    logic [MaxDigits5-1:0][Digit5Width-1:0] c5;
    logic [MaxDigits3-1:0][IndexWidth-1:0] place3;
    logic [MaxDigits5-1:0][IndexWidth-1:0] place5;
  } ppl_size_entry_t;

  typedef struct packed {
    logic [SizeWidth-1:0] size;
    logic [P2Width-1:0] n2_log2;
    logic [P3Width-1:0] p3;
    logic [P5Width-1:0] p5;
    logic [Group3Width-1:0] n3;
    logic [Group5Width-1:0] n5;
    logic [SizeWidth-1:0] n23;
    logic [IndexWidth-1:0] c2;
    logic [MaxDigits3-1:0][Digit3Width-1:0] c3;
    logic [MaxDigits5-1:0][Digit5Width-1:0] c5;
    logic [MaxDigits3-1:0][IndexWidth-1:0] place3;
    logic [MaxDigits5-1:0][IndexWidth-1:0] place5;
    logic [PassWidth:0] num_passes;
    logic [FirstLog2Width-1:0] first_log2;
    logic [OutputShiftWidth-1:0] output_shift;
    ppl_pass_t [MaxPasses-1:0] passes;
  } ppl_plan_t;

  typedef struct packed {
    ppl_job_t  job;
    ppl_plan_t plan;
  } ppl_planned_t;

  typedef struct packed {
    ppl_job_t job;
    ppl_plan_t plan;
    logic [BufferWidth-1:0] buffer;
    logic [PeakWidth-1:0] peak;
  } ppl_loaded_t;

  // range of the words a pass wrote, per component
  typedef struct packed {
    logic signed [WordWidth-1:0] i_max;
    logic signed [WordWidth-1:0] i_min;
    logic signed [WordWidth-1:0] q_max;
    logic signed [WordWidth-1:0] q_min;
  } ppl_range_t;

  typedef struct packed {
    ppl_job_t job;
    ppl_plan_t plan;
    logic [BufferWidth-1:0] buffer;
    logic signed [ExpWidth-1:0] exponent;
    ppl_range_t range;
    logic [SatWidth-1:0] sat_count;
  } ppl_computed_t;

  // what the completion stage needs of a job or an error token
  typedef struct packed {
    logic [SeqWidth-1:0] seq;
    logic [RingIndexWidth-1:0] desc_index;
    logic [TagWidth-1:0] tag;
    ppl_err_e error;
    logic signed [ExpWidth-1:0] exponent;
    logic [MagWidth-1:0] peak;
    logic [SatWidth-1:0] sat_count;
  } ppl_result_t;

  // dma client side
  // beats counts client beats of four samples, which the DMA gathers or scatters at the stride
  typedef struct packed {
    logic [AddrWidth-1:0] addr;
    logic [DmaBeatsWidth-1:0] beats;
    logic [StrideWidth-1:0] stride;
    logic [DmaTagWidth-1:0] tag;
  } ppl_dma_req_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic error;
    logic last;
    logic [DmaTagWidth-1:0] tag;
  } ppl_dma_rdata_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrobeWidth-1:0] strb;
    logic last;
  } ppl_dma_wdata_t;

  typedef struct packed {
    logic error;
    logic [DmaTagWidth-1:0] tag;
  } ppl_dma_done_t;

  // buffer pool lane ports
  typedef struct packed {
    logic valid;
    logic [BankWidth-1:0] bank;
    logic [OffsetWidth-1:0] offset;
    ppl_word_t data;
  } ppl_lane_t;

  typedef struct packed {
    logic [BufferWidth-1:0]   buffer;
    ppl_lane_t [NumLanes-1:0] lanes;
  } ppl_port_t;

  typedef struct packed {
    logic [NumLanes-1:0] valid;
    ppl_word_t [NumLanes-1:0] data;
  } ppl_rdata_t;

  // register block to the queues
  typedef struct packed {
    logic enable;
    logic [AddrWidth-1:0] dring_base;
    logic [RingLog2Width-1:0] dring_log2;
    logic [RingIndexWidth-1:0] dring_prod;
    logic dring_clear;
    logic [AddrWidth-1:0] cring_base;
    logic [RingLog2Width-1:0] cring_log2;
    logic [RingIndexWidth-1:0] cring_cons;
    logic cring_clear;
  } ppl_regs_cfg_t;

  typedef struct packed {
    logic busy;
    logic idle;
    logic [RingIndexWidth-1:0] dring_cons;
    logic [RingIndexWidth-1:0] cring_prod;
    logic cpl_done;
    logic cpl_error;
    logic [RingIndexWidth-1:0] cpl_error_index;
  } ppl_regs_status_t;

  // AXI4 master
  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [AddrWidth-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [DataWidth-1:0] data;
    logic [StrobeWidth-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    logic [IdWidth-1:0] id;
    logic [DataWidth-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    axi_b_t b;
    logic   b_valid;
    logic   ar_ready;
    axi_r_t r;
    logic   r_valid;
  } axi_rsp_t;

  // AXI4-Lite slave
  typedef struct packed {
    logic [LiteAddrWidth-1:0] addr;
    logic [2:0] prot;
  } lite_ax_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0]   data;
    logic [LiteDataWidth/8-1:0] strb;
  } lite_w_t;

  typedef struct packed {
    logic [LiteDataWidth-1:0] data;
    logic [1:0] resp;
  } lite_r_t;

  typedef struct packed {
    lite_ax_t aw;
    logic aw_valid;
    lite_w_t w;
    logic w_valid;
    logic b_ready;
    lite_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } lite_req_t;

  typedef struct packed {
    logic aw_ready;
    logic w_ready;
    logic [1:0] b_resp;
    logic b_valid;
    logic ar_ready;
    lite_r_t r;
    logic r_valid;
  } lite_rsp_t;

  localparam logic [1:0] RespOkay = 2'b00;
  localparam logic [1:0] RespSlvErr = 2'b10;
  localparam logic [1:0] RespDecErr = 2'b11;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam int unsigned MaxBurstBeats = 16;

  // fixed latencies between units
  localparam int unsigned PoolReadLatency = 3;
  localparam int unsigned TwiddleLatency = 2;
  localparam int unsigned ButterflyLatency = 10;
  localparam int unsigned ButterflySatWidth = 6;
  localparam int unsigned RangeLatency = 5;

  // base-3 and base-5 digit vectors, least significant digit first
  typedef logic [MaxDigits3-1:0][Digit3Width-1:0] ppl_digits3_t;
  typedef logic [MaxDigits5-1:0][Digit5Width-1:0] ppl_digits5_t;

  // sum of two vectors of count digits, the carry out of the top digit is dropped, which is
  // the reduction modulo 3^count or 5^count
  function automatic ppl_digits3_t add_digits3(ppl_digits3_t a, ppl_digits3_t b,
                                               logic [P3Width-1:0] count);
    ppl_digits3_t sum;
    logic carry;
    logic [2:0] total;
    carry = 1'b0;
    for (int i = 0; i < MaxDigits3; i++) begin
      total  = 3'(a[i]) + 3'(b[i]) + 3'(carry);
      carry  = total >= 3'd3;
      sum[i] = carry ? Digit3Width'(total - 3'd3) : Digit3Width'(total);
      if (P3Width'(i) >= count) begin
        sum[i] = '0;
      end
    end
    return sum;
  endfunction

  function automatic ppl_digits5_t add_digits5(ppl_digits5_t a, ppl_digits5_t b,
                                               logic [P5Width-1:0] count);
    ppl_digits5_t sum;
    logic carry;
    logic [3:0] total;
    carry = 1'b0;
    for (int i = 0; i < MaxDigits5; i++) begin
      total  = 4'(a[i]) + 4'(b[i]) + 4'(carry);
      carry  = total >= 4'd5;
      sum[i] = carry ? Digit5Width'(total - 4'd5) : Digit5Width'(total);
      if (P5Width'(i) >= count) begin
        sum[i] = '0;
      end
    end
    return sum;
  endfunction

  // one's-complement magnitude of a stored word component, whose leading one gives its bits
  function automatic logic [PeakWidth-1:0] word_magnitude(input logic signed [WordWidth-1:0] value);
    return value[PeakWidth-1:0] ^ {PeakWidth{value[WordWidth-1]}};
  endfunction

  // operand shift of a pass from the peak of the words it reads, b - 17 up to b = 17, b - 16 above
  function automatic logic signed [ShiftWidth-1:0] operand_shift(
      input ppl_mode_e mode, input logic [2:0] fixed_shift, input logic [PeakWidth-1:0] peak);
    logic signed [ShiftWidth-1:0] dynamic_shift;
    dynamic_shift = -ShiftWidth'(OperandWidth - 1);
    for (int position = 0; position < PeakWidth; position++) begin
      if (peak[position]) begin
        if (position < OperandWidth - 1) begin
          dynamic_shift = ShiftWidth'(position + 2 - OperandWidth);
        end else begin
          dynamic_shift = ShiftWidth'(position + 3 - OperandWidth);
        end
      end
    end
    unique case (mode)
      ModeDynamic: return dynamic_shift;
      ModeFixed: return ShiftWidth'(fixed_shift);
      default: return '0;
    endcase
  endfunction

endpackage
