module ppl_bank_map
  import ppl_pkg::*;
(
    // only first_log2 of the plan matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t                   plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ IndexWidth-1:0] index_i,
    output logic      [  BankWidth-1:0] bank_o,
    output logic      [OffsetWidth-1:0] offset_o
);

  localparam int unsigned UpperWidth = 3 * BankWidth;

  logic [ BankWidth-1:0] first_term;
  logic [UpperWidth-1:0] upper;
  logic [ BankWidth-1:0] digit_sum_low;
  logic [ BankWidth-1:0] digit_sum_high;

  // first digit scaled by 8 / r_0, later digits shifted down to bit 0
  always_comb begin
    unique case (plan_i.first_log2)
      2'd1: begin
        first_term = {index_i[0], 2'b00};
        upper = index_i[UpperWidth:1];
      end
      2'd2: begin
        first_term = {index_i[1:0], 1'b0};
        upper = index_i[UpperWidth+1:2];
      end
      default: begin
        first_term = index_i[2:0];
        upper = index_i[UpperWidth+2:3];
      end
    endcase
  end

  // digit sum mod 8
  assign digit_sum_low = first_term + upper[2:0];
  assign digit_sum_high = upper[5:3] + upper[8:6];
  assign bank_o = digit_sum_low + digit_sum_high;

  assign offset_o = index_i[IndexWidth-1:BankWidth];

endmodule
