module ppl_formal_bank
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
#(
    parameter int unsigned P2 = 2,
    parameter int unsigned P3 = 1,
    parameter int unsigned P5 = 0
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [IndexWidth-1:0] first_i,
    input logic [IndexWidth-1:0] second_i
);

  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(job_of(P2, P3, P5));
  localparam int unsigned Size = size_of(P2, P3, P5);

  logic [  BankWidth-1:0] first_bank;
  logic [  BankWidth-1:0] second_bank;
  logic [OffsetWidth-1:0] first_offset;
  logic [OffsetWidth-1:0] second_offset;

  // odd sums from the reference, as every producer must supply them
  ppl_bank_map u_first (
      .plan_i   (Plan),
      .index_i  (first_i),
      .odd_sum_i(BankWidth'(odd_sum(P2, P3, P5, 32'(first_i)))),
      .bank_o   (first_bank),
      .offset_o (first_offset)
  );

  ppl_bank_map u_second (
      .plan_i   (Plan),
      .index_i  (second_i),
      .odd_sum_i(BankWidth'(odd_sum(P2, P3, P5, 32'(second_i)))),
      .bank_o   (second_bank),
      .offset_o (second_offset)
  );

  logic in_job;
  logic bank_matches;
  logic places_differ;

  assign in_job = 32'(first_i) < Size && 32'(second_i) < Size;
  assign bank_matches = 32'(first_bank) == bank_of(P2, P3, P5, 32'(first_i));
  assign places_differ = first_i == second_i ||
      {first_bank, first_offset} != {second_bank, second_offset};

`ifdef FORMAL
  always_comb begin
    assume (rst_ni);
    assume (in_job);
    assert (bank_matches);
    assert (places_differ);
  end
`else
  int failures = 0;

  a_bank_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_job |-> bank_matches)
  else failures++;

  a_places_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_job |-> places_differ)
  else failures++;
`endif

endmodule
