module ppl_dma_arbiter #(
    parameter  int unsigned NumInputs  = 2,
    localparam int unsigned IndexWidth = (NumInputs > 1) ? $clog2(NumInputs) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic [ NumInputs-1:0] request_i,
    input  logic                  enable_i,
    output logic [ NumInputs-1:0] grant_o,
    output logic [IndexWidth-1:0] index_o
);

  logic [IndexWidth-1:0] previous_q;
  logic [ NumInputs-1:0] after_previous;
  logic [ NumInputs-1:0] preferred;
  logic [ NumInputs-1:0] candidates;

  // inputs after the previous winner go first
  always_comb begin
    for (int i = 0; i < NumInputs; i++) begin
      after_previous[i] = (IndexWidth'(i) > previous_q);
    end
  end

  assign preferred  = request_i & after_previous;
  assign candidates = (preferred != '0) ? preferred : request_i;

  // lowest candidate wins
  always_comb begin
    grant_o = '0;
    index_o = '0;
    for (int i = NumInputs - 1; i >= 0; i--) begin
      if (candidates[i]) begin
        grant_o = '0;
        grant_o[i] = 1'b1;
        index_o = IndexWidth'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      previous_q <= IndexWidth'(NumInputs - 1);
    end else if (enable_i && (request_i != '0)) begin
      previous_q <= index_o;
    end
  end

`ifndef SYNTHESIS
  a_grant_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));

  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);

  a_grant_when_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (request_i != '0) |-> (grant_o != '0));
`endif

endmodule
