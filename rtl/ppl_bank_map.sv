module ppl_bank_map
  import ppl_pkg::*;
(
    input  ppl_plan_t              plan_i,
    input  logic [ IndexWidth-1:0] index_i,
    output logic [  BankWidth-1:0] bank_o,
    output logic [OffsetWidth-1:0] offset_o
);

endmodule
