module ppl_butterfly
  import ppl_pkg::*;
#(
    parameter type side_t = logic
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic                               valid_i,
    input logic         [       NumLanes-1:0] lane_valid_i,
    input ppl_radix_e                         radix_i,
    input logic signed  [     ShiftWidth-1:0] shift_i,
    input logic         [StoreShiftWidth-1:0] store_shift_i,
    input ppl_word_t    [       NumLanes-1:0] data_i,
    input ppl_twiddle_t [NumTwiddlePorts-1:0] twiddle_i,
    input side_t                              side_i,

    output logic                              valid_o,
    output ppl_word_t [         NumLanes-1:0] data_o,
    output logic      [ButterflySatWidth-1:0] sat_o,
    output side_t                             side_o
);

  localparam int unsigned TermWidth = OperandWidth + 2;
  localparam int unsigned SumWidth = TermWidth + 4;
  localparam int unsigned AddendWidth = 3;
  localparam int unsigned HalfLowWidth = 2;
  localparam int unsigned LaneEvents = 2 * NumLanes;
  localparam int unsigned EventCountWidth = $clog2(LaneEvents + 1);
  localparam int unsigned StageCount = 10;
  localparam int unsigned MultiplyStage = 1;
  localparam int unsigned KernelStage = 3;
  localparam int unsigned StoreStage = 9;
  localparam int unsigned Radix3Lanes = 6;
  localparam int unsigned Radix5Lanes = 5;

  if (ButterflyLatency != StageCount) begin : gen_latency_check
    $error("ButterflyLatency must equal the butterfly pipeline depth");
  end

  function automatic logic [AddendWidth-1:0] store_half(logic [StoreShiftWidth-1:0] store_shift);
    return store_shift == '0 ? '0 : AddendWidth'(1) << (store_shift - 2'd1);
  endfunction

  // lanes that carry a leg, and the twiddle port of each lane
  logic [NumLanes-1:0] used_lanes;
  logic [$clog2(NumTwiddlePorts)-1:0] lane_port[1:NumLanes-1];

  always_comb begin
    unique case (radix_i)
      Radix3:  used_lanes = NumLanes'((1 << Radix3Lanes) - 1);
      Radix5:  used_lanes = NumLanes'((1 << Radix5Lanes) - 1);
      default: used_lanes = '1;
    endcase
    for (int unsigned lane = 1; lane < NumLanes; lane++) begin
      lane_port[lane] = $clog2(NumTwiddlePorts)'(lane - 1);
      if (radix_i == Radix3 && lane > Radix3Lanes / 2) begin
        lane_port[lane] = $clog2(NumTwiddlePorts)'(lane - 1 - Radix3Lanes / 2);
      end
    end
  end

  // control pipeline
  logic valid_q[1:StageCount];
  side_t side_q[1:StageCount];
  ppl_radix_e radix_q[1:KernelStage];
  logic [StoreShiftWidth-1:0] store_shift_q[1:StoreStage];
  logic [NumLanes-1:0] count_lanes_q[1:StageCount-1];
  ppl_twiddle_t twiddle_q[1:NumLanes-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = 1; stage <= StageCount; stage++) begin
        valid_q[stage] <= 1'b0;
        side_q[stage]  <= '0;
      end
      for (int unsigned stage = 1; stage <= KernelStage; stage++) begin
        radix_q[stage] <= Radix2;
      end
      for (int unsigned stage = 1; stage <= StoreStage; stage++) begin
        store_shift_q[stage] <= '0;
      end
      for (int unsigned stage = 1; stage < StageCount; stage++) begin
        count_lanes_q[stage] <= '0;
      end
    end else begin
      valid_q[1] <= valid_i;
      side_q[1]  <= side_i;
      for (int unsigned stage = 2; stage <= StageCount; stage++) begin
        valid_q[stage] <= valid_q[stage-1];
        side_q[stage]  <= side_q[stage-1];
      end
      radix_q[1] <= radix_i;
      for (int unsigned stage = 2; stage <= KernelStage; stage++) begin
        radix_q[stage] <= radix_q[stage-1];
      end
      store_shift_q[1] <= store_shift_i;
      for (int unsigned stage = 2; stage <= StoreStage; stage++) begin
        store_shift_q[stage] <= store_shift_q[stage-1];
      end
      count_lanes_q[1] <= lane_valid_i & used_lanes;
      for (int unsigned stage = 2; stage < StageCount; stage++) begin
        count_lanes_q[stage] <= count_lanes_q[stage-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned lane = 1; lane < NumLanes; lane++) begin
      twiddle_q[lane] <= twiddle_i[lane_port[lane]];
    end
  end

  // operands
  logic signed [OperandWidth-1:0] floor_re[NumLanes];
  logic signed [OperandWidth-1:0] floor_im[NumLanes];
  logic [NumLanes-1:0] round_re;
  logic [NumLanes-1:0] round_im;
  logic [LaneEvents-1:0] operand_sat;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_operand
    ppl_butterfly_operand u_operand_re (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(data_i[lane].i),
        .shift_i(shift_i),
        .floor_o(floor_re[lane]),
        .round_o(round_re[lane]),
        .sat_o  (operand_sat[2*lane])
    );

    ppl_butterfly_operand u_operand_im (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .value_i(data_i[lane].q),
        .shift_i(shift_i),
        .floor_o(floor_im[lane]),
        .round_o(round_im[lane]),
        .sat_o  (operand_sat[2*lane+1])
    );
  end

  // the store rounding half enters once per butterfly, on its leg 0
  // The Winograd kernels double or quadruple t_0, so leg 0 carries the half shifted down
  // and the kernel appends the bits shifted out.
  logic [ AddendWidth-1:0] leg_half;
  logic [HalfLowWidth-1:0] kernel_half;
  logic [HalfLowWidth-1:0] half_low;

  always_comb begin
    leg_half = store_half(store_shift_q[MultiplyStage]);
    unique case (radix_q[MultiplyStage])
      Radix3:  leg_half = leg_half >> 1;
      Radix5:  leg_half = leg_half >> 2;
      default: ;
    endcase
  end

  always_comb begin
    kernel_half = HalfLowWidth'(store_half(store_shift_q[KernelStage]));
    unique case (radix_q[KernelStage])
      Radix3:  half_low = {1'b0, kernel_half[0]};
      Radix5:  half_low = kernel_half[1:0];
      default: half_low = '0;
    endcase
  end

  // twiddle products, or the operand itself where the leg has no twiddle
  logic signed [TermWidth-1:0] term_re[NumLanes];
  logic signed [TermWidth-1:0] term_im[NumLanes];
  logic [TwiddleFracBits-1:0] fraction_re[NumLanes];
  logic [TwiddleFracBits-1:0] fraction_im[NumLanes];
  logic [NumLanes-1:0] exact;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_cmul
    ppl_twiddle_t twiddle;
    logic bypass;
    logic leg_zero;

    if (lane == 0) begin : gen_leg_zero
      assign twiddle  = '0;
      assign bypass   = 1'b1;
      assign leg_zero = 1'b1;
    end else begin : gen_leg
      assign twiddle = twiddle_q[lane];
      always_comb begin
        unique case (radix_q[MultiplyStage])
          Radix8: begin
            bypass   = 1'b0;
            leg_zero = 1'b0;
          end
          Radix3: begin
            bypass   = lane == Radix3Lanes / 2 || lane >= Radix3Lanes;
            leg_zero = lane == Radix3Lanes / 2;
          end
          Radix5: begin
            bypass   = lane >= Radix5Lanes;
            leg_zero = 1'b0;
          end
          Radix4: begin
            bypass   = 1'b1;
            leg_zero = (lane & 3) == 0;
          end
          default: begin
            bypass   = 1'b1;
            leg_zero = (lane & 1) == 0;
          end
        endcase
      end
    end

    ppl_butterfly_cmul #(
        .TermWidth  (TermWidth),
        .AddendWidth(AddendWidth)
    ) u_cmul (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .floor_re_i   (floor_re[lane]),
        .floor_im_i   (floor_im[lane]),
        .round_re_i   (round_re[lane]),
        .round_im_i   (round_im[lane]),
        .twiddle_i    (twiddle),
        .bypass_i     (bypass),
        .addend_i     (leg_zero ? leg_half : '0),
        .term_re_o    (term_re[lane]),
        .term_im_o    (term_im[lane]),
        .fraction_re_o(fraction_re[lane]),
        .fraction_im_o(fraction_im[lane]),
        .exact_o      (exact[lane])
    );
  end

  // operand saturation count, valid lanes only
  function automatic logic [LaneEvents-1:0] count_events(logic [NumLanes-1:0] lanes);
    logic [LaneEvents-1:0] events;
    for (int unsigned lane = 0; lane < NumLanes; lane++) begin
      events[2*lane]   = lanes[lane];
      events[2*lane+1] = lanes[lane];
    end
    return events;
  endfunction

  logic [EventCountWidth-1:0] operand_count_q[MultiplyStage+1:StageCount-1];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned stage = MultiplyStage + 1; stage < StageCount; stage++) begin
        operand_count_q[stage] <= '0;
      end
    end else begin
      operand_count_q[MultiplyStage+1] <= EventCountWidth'($countones(
          operand_sat & count_events(count_lanes_q[MultiplyStage])
      ));
      for (int unsigned stage = MultiplyStage + 2; stage < StageCount; stage++) begin
        operand_count_q[stage] <= operand_count_q[stage-1];
      end
    end
  end

  // kernel
  logic signed [SumWidth-1:0] sum_re[NumLanes];
  logic signed [SumWidth-1:0] sum_im[NumLanes];

  ppl_butterfly_kernel #(
      .TermWidth(TermWidth),
      .SumWidth (SumWidth)
  ) u_kernel (
      .clk_i        (clk_i),
      .radix_i      (radix_q[KernelStage]),
      .term_re_i    (term_re),
      .term_im_i    (term_im),
      .fraction_re_i(fraction_re),
      .fraction_im_i(fraction_im),
      .exact_i      (exact),
      .half_low_i   (half_low),
      .sum_re_o     (sum_re),
      .sum_im_o     (sum_im)
  );

  // store
  ppl_word_t [NumLanes-1:0] word;
  logic [LaneEvents-1:0] store_sat;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : gen_store
    ppl_butterfly_store #(
        .SumWidth(SumWidth)
    ) u_store_re (
        .sum_i        (sum_re[lane]),
        .store_shift_i(store_shift_q[StoreStage]),
        .word_o       (word[lane].i),
        .sat_o        (store_sat[2*lane])
    );

    ppl_butterfly_store #(
        .SumWidth(SumWidth)
    ) u_store_im (
        .sum_i        (sum_im[lane]),
        .store_shift_i(store_shift_q[StoreStage]),
        .word_o       (word[lane].q),
        .sat_o        (store_sat[2*lane+1])
    );
  end

  // saturation total
  logic [EventCountWidth-1:0] store_count;

  assign store_count = EventCountWidth'($countones(
      store_sat & count_events(count_lanes_q[StageCount-1])
  ));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_o <= '0;
    end else begin
      sat_o <= ButterflySatWidth'(operand_count_q[StageCount-1]) + ButterflySatWidth'(store_count);
    end
  end

  always_ff @(posedge clk_i) begin
    data_o <= word;
  end

  assign valid_o = valid_q[StageCount];
  assign side_o  = side_q[StageCount];

`ifndef SYNTHESIS
  localparam logic signed [ShiftWidth-1:0] MinShift = -ShiftWidth'(17);
  localparam logic signed [ShiftWidth-1:0] MaxShift = ShiftWidth'(7);
  localparam logic signed [TwiddleWidth-1:0] Unity = TwiddleWidth'(1 << TwiddleFracBits);

  a_radix_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> radix_i inside {Radix2, Radix4, Radix8, Radix3, Radix5});
  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> shift_i >= MinShift && shift_i <= MaxShift);
  a_store_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && radix_i inside {Radix2, Radix4, Radix8} |-> store_shift_i <= 2'd2);
  a_winograd_store_shift :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && radix_i inside {Radix3, Radix5} |-> store_shift_i != 2'd0);
  for (genvar port = 0; port < NumTwiddlePorts; port++) begin : gen_twiddle_check
    localparam bit Radix3Port = port < Radix3Lanes / 2 - 1;
    localparam bit Radix5Port = port < Radix5Lanes - 1;

    a_twiddle_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        valid_i && (radix_i == Radix8 || (radix_i == Radix3 && Radix3Port) ||
        (radix_i == Radix5 && Radix5Port)) |->
        twiddle_i[port].re <= Unity && twiddle_i[port].re >= -Unity &&
        twiddle_i[port].im <= Unity && twiddle_i[port].im >= -Unity);
  end
  a_latency :
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_i |-> ##StageCount valid_o);
  a_sat_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o |-> sat_o <= ButterflySatWidth'(2 * LaneEvents));
`endif

endmodule
