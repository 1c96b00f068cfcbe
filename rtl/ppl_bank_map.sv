module ppl_bank_map
  import ppl_pkg::*;
(
    // only the 2-group fields of the plan matter here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t                   plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ IndexWidth-1:0] index_i,
    input  logic      [  BankWidth-1:0] odd_sum_i,
    output logic      [  BankWidth-1:0] bank_o,
    output logic      [OffsetWidth-1:0] offset_o
);

  localparam int unsigned RadixDigits = 3;
  localparam int unsigned UpperWidth = RadixDigits * BankWidth;
  localparam int unsigned LowWidth = IndexWidth;

  logic [LowWidth-1:0] low_mask;
  logic [LowWidth-1:0] low;
  logic [BankWidth-1:0] first_term;
  logic [RadixDigits-1:0][BankWidth-1:0] upper;
  logic [BankWidth-1:0] digit_sum_low;
  logic [BankWidth-1:0] digit_sum_high;

  // the 2-group index is the low n2_log2 bits, the odd digits above it arrive as a sum
  always_comb begin
    for (int unsigned position = 0; position < LowWidth; position++) begin
      low_mask[position] = position < 32'(plan_i.n2_log2);
    end
  end

  assign low = index_i & low_mask;

  // first digit scaled by 8 / r_0, radix-8 digits shifted down to bit 0
  always_comb begin
    unique case (int'(plan_i.first_log2))
      1: begin
        first_term = BankWidth'(low[0]) << (BankWidth - 1);
        upper = low[1+:UpperWidth];
      end
      2: begin
        first_term = BankWidth'(low[1:0]) << (BankWidth - 2);
        upper = low[2+:UpperWidth];
      end
      default: begin
        first_term = low[BankWidth-1:0];
        upper = low[BankWidth+:UpperWidth];
      end
    endcase
  end

  // digit sum mod 8
  assign digit_sum_low = first_term + upper[0];
  assign digit_sum_high = upper[1] + upper[2] + odd_sum_i;
  assign bank_o = digit_sum_low + digit_sum_high;

  assign offset_o = index_i[IndexWidth-1:BankWidth];

endmodule
