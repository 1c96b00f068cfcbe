module ppl_digit_reverse
  import ppl_pkg::*;
(
    // only n2_log2 of the plan matters here
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t                  plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [IndexWidth-1:0] sample_i,
    output logic      [IndexWidth-1:0] index_o
);

  localparam int unsigned DigitWidth = ppl_plan_pkg::Radix8Log2;
  localparam int unsigned Radix4Width = 2;

  // 2-group index n2 to t2, the radix-8 digits swap ends and the short first digit lands at the bottom
  always_comb begin
    index_o = '0;
    unique case (plan_i.n2_log2)
      P2Width'(2): index_o[1:0] = sample_i[0+:Radix4Width];
      P2Width'(3): index_o[2:0] = sample_i[0+:DigitWidth];
      P2Width'(4): index_o[3:0] = {sample_i[0+:DigitWidth], sample_i[DigitWidth]};
      P2Width'(5): index_o[4:0] = {sample_i[0+:DigitWidth], sample_i[DigitWidth+:Radix4Width]};
      P2Width'(6): index_o[5:0] = {sample_i[0+:DigitWidth], sample_i[DigitWidth+:DigitWidth]};
      P2Width'(7):
      index_o[6:0] = {
        sample_i[0+:DigitWidth], sample_i[DigitWidth+:DigitWidth], sample_i[2*DigitWidth]
      };
      P2Width'(8):
      index_o[7:0] = {
        sample_i[0+:DigitWidth],
        sample_i[DigitWidth+:DigitWidth],
        sample_i[2*DigitWidth+:Radix4Width]
      };
      P2Width'(9):
      index_o[8:0] = {
        sample_i[0+:DigitWidth],
        sample_i[DigitWidth+:DigitWidth],
        sample_i[2*DigitWidth+:DigitWidth]
      };
      P2Width'(10):
      index_o[9:0] = {
        sample_i[0+:DigitWidth],
        sample_i[DigitWidth+:DigitWidth],
        sample_i[2*DigitWidth+:DigitWidth],
        sample_i[3*DigitWidth]
      };
      P2Width'(11):
      index_o[10:0] = {
        sample_i[0+:DigitWidth],
        sample_i[DigitWidth+:DigitWidth],
        sample_i[2*DigitWidth+:DigitWidth],
        sample_i[3*DigitWidth+:Radix4Width]
      };
      P2Width'(12):
      index_o[11:0] = {
        sample_i[0+:DigitWidth],
        sample_i[DigitWidth+:DigitWidth],
        sample_i[2*DigitWidth+:DigitWidth],
        sample_i[3*DigitWidth+:DigitWidth]
      };
      default: index_o = '0;
    endcase
  end

endmodule
