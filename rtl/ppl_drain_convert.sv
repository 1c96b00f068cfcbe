module ppl_drain_convert
  import ppl_pkg::*;
#(
    parameter int unsigned ContextWidth = 3
) (
    input  logic                            clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                            rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                            valid_i,
    input  logic                            last_i,
    input  logic        [ ContextWidth-1:0] context_i,
    input  logic                            inverse_i,
    input  logic signed [   ShiftWidth-1:0] shift_i,
    input  ppl_word_t   [  BeatSamples-1:0] words_i,
    output logic                            valid_o,
    output logic                            last_o,
    output logic        [ ContextWidth-1:0] context_o,
    output ppl_sample_t [  BeatSamples-1:0] samples_o,
    output logic        [2*BeatSamples-1:0] sat_o
);

  localparam int unsigned Components = 2 * BeatSamples;
  localparam int unsigned NegWidth = WordWidth + 1;
  localparam int unsigned SumWidth = WordWidth + 2;
  localparam int unsigned AmountWidth = $clog2(NegWidth);
  localparam int unsigned MaxLeft = SampleWidth - 1;
  localparam int unsigned WideWidth = SumWidth + MaxLeft;
  localparam int unsigned Stages = 4;

  localparam logic signed [WideWidth-1:0] SampleMax = WideWidth'((1 << (SampleWidth - 1)) - 1);
  localparam logic signed [WideWidth-1:0] SampleMin = -WideWidth'(1 << (SampleWidth - 1));

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;
  logic [Stages-1:0][ContextWidth-1:0] context_q;

  // unpacked so that every element keeps its sign
  logic signed [NegWidth-1:0] neg_q[Components];
  logic signed [SumWidth-1:0] sum_q[Components];
  logic signed [WideWidth-1:0] wide_q[Components];
  logic signed [SampleWidth-1:0] sample_q[Components];
  logic [Components-1:0] sat_q;

  // the shift travels with its beat, because beats of different jobs follow each other
  logic signed [ShiftWidth-1:0] round_shift_q;
  logic signed [ShiftWidth-1:0] move_shift_q;
  logic round_right;
  logic move_right;
  logic [AmountWidth-1:0] round_amount;
  logic [AmountWidth-1:0] right_amount;
  logic [AmountWidth-1:0] left_amount;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      round_shift_q <= '0;
      move_shift_q  <= '0;
    end else begin
      if (valid_i) begin
        round_shift_q <= shift_i;
      end
      if (valid_q[0]) begin
        move_shift_q <= round_shift_q;
      end
    end
  end

  assign round_right  = round_shift_q > 0;
  assign round_amount = round_shift_q[AmountWidth-1:0];
  assign move_right   = move_shift_q > 0;
  assign right_amount = move_shift_q[AmountWidth-1:0];
  assign left_amount  = '0 - move_shift_q[AmountWidth-1:0];

  // control pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      last_q    <= '0;
      context_q <= '0;
    end else begin
      valid_q   <= {valid_q[Stages-2:0], valid_i};
      last_q    <= {last_q[Stages-2:0], valid_i && last_i};
      context_q <= {context_q[Stages-2:0], context_i};
    end
  end

  for (genvar c = 0; c < Components; c++) begin : g_component
    logic signed [WordWidth-1:0] word;
    logic signed [SumWidth-1:0] bias;
    logic carry;
    logic signed [WideWidth-1:0] sum_wide;

    assign word = c[0] ? words_i[c/2].q : words_i[c/2].i;

    // exact negation, one bit wider so that -2^19 cannot wrap
    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        neg_q[c] <= (c[0] && inverse_i) ? -NegWidth'(word) : NegWidth'(word);
      end
    end

    // convergent rounding folded into one add: 2^(s-1) - 1 as a mask, bit s of the value as the carry
    always_comb begin
      bias  = '0;
      carry = 1'b0;
      if (round_right) begin
        bias  = ~({SumWidth{1'b1}} << (round_amount - 1'b1));
        carry = neg_q[c][round_amount];
      end
    end

    always_ff @(posedge clk_i) begin
      if (valid_q[0]) begin
        sum_q[c] <= SumWidth'(neg_q[c]) + bias + SumWidth'(carry);
      end
    end

    // shift
    assign sum_wide = WideWidth'(sum_q[c]);

    always_ff @(posedge clk_i) begin
      if (valid_q[1]) begin
        wide_q[c] <= move_right ? (sum_wide >>> right_amount) : (sum_wide <<< left_amount);
      end
    end

    // saturate to 16 bits
    always_ff @(posedge clk_i) begin
      if (valid_q[2]) begin
        if (wide_q[c] > SampleMax) begin
          sample_q[c] <= SampleMax[SampleWidth-1:0];
          sat_q[c]    <= 1'b1;
        end else if (wide_q[c] < SampleMin) begin
          sample_q[c] <= SampleMin[SampleWidth-1:0];
          sat_q[c]    <= 1'b1;
        end else begin
          sample_q[c] <= wide_q[c][SampleWidth-1:0];
          sat_q[c]    <= 1'b0;
        end
      end
    end
  end

  assign valid_o = valid_q[Stages-1];
  assign last_o = last_q[Stages-1];
  assign context_o = context_q[Stages-1];
  assign sat_o = sat_q;

  for (genvar j = 0; j < BeatSamples; j++) begin : g_sample
    assign samples_o[j].i = sample_q[2*j];
    assign samples_o[j].q = sample_q[2*j+1];
  end

`ifndef SYNTHESIS
  localparam logic signed [ShiftWidth-1:0] MinShift = -ShiftWidth'(MaxLeft);
  localparam logic signed [ShiftWidth-1:0] MaxShift = ShiftWidth'(NegWidth - 1);

  a_shift_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i |-> (shift_i >= MinShift) && (shift_i <= MaxShift));
`endif

endmodule
