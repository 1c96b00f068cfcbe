module ppl_digit_reverse
  import ppl_pkg::*;
(
    input  ppl_plan_t             plan_i,
    input  logic [IndexWidth-1:0] sample_i,
    output logic [IndexWidth-1:0] index_o
);

endmodule
