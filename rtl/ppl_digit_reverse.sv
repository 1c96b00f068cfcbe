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

  // 2-group index n2 to t2, the radix-8 digits swap ends and the short first digit lands at the bottom
  always_comb begin
    index_o = '0;
    unique case (plan_i.n2_log2)
      4'd2: index_o[1:0] = sample_i[1:0];
      4'd3: index_o[2:0] = sample_i[2:0];
      4'd4: index_o[3:0] = {sample_i[2:0], sample_i[3]};
      4'd5: index_o[4:0] = {sample_i[2:0], sample_i[4:3]};
      4'd6: index_o[5:0] = {sample_i[2:0], sample_i[5:3]};
      4'd7: index_o[6:0] = {sample_i[2:0], sample_i[5:3], sample_i[6]};
      4'd8: index_o[7:0] = {sample_i[2:0], sample_i[5:3], sample_i[7:6]};
      4'd9: index_o[8:0] = {sample_i[2:0], sample_i[5:3], sample_i[8:6]};
      4'd10: index_o[9:0] = {sample_i[2:0], sample_i[5:3], sample_i[8:6], sample_i[9]};
      4'd11: index_o[10:0] = {sample_i[2:0], sample_i[5:3], sample_i[8:6], sample_i[10:9]};
      4'd12: index_o[11:0] = {sample_i[2:0], sample_i[5:3], sample_i[8:6], sample_i[11:9]};
      default: index_o = '0;
    endcase
  end

endmodule
