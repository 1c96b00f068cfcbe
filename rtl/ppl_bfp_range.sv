module ppl_bfp_range
  import ppl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // words written by a pass
    input logic                     valid_i,
    input logic      [NumLanes-1:0] lane_valid_i,
    input ppl_word_t [NumLanes-1:0] data_i,
    input logic                     last_i,

    // range of the finished pass
    output logic       range_valid_o,
    output ppl_range_t range_o
);

  localparam int unsigned Levels = $clog2(NumLanes);
  localparam logic signed [WordWidth-1:0] Lowest = {1'b1, {(WordWidth - 1) {1'b0}}};
  localparam logic signed [WordWidth-1:0] Highest = {1'b0, {(WordWidth - 1) {1'b1}}};

  // one tree level per stage, level 0 holds the masked lanes
  ppl_range_t [Levels:0][NumLanes-1:0] tree_q;
  logic       [Levels:0]               tree_valid_q;
  logic       [Levels:0]               tree_last_q;
  ppl_range_t                          accum_q;
  logic                                accum_open_q;

  function automatic ppl_range_t merge(input ppl_range_t a, input ppl_range_t b);
    merge.i_max = (a.i_max > b.i_max) ? a.i_max : b.i_max;
    merge.i_min = (a.i_min < b.i_min) ? a.i_min : b.i_min;
    merge.q_max = (a.q_max > b.q_max) ? a.q_max : b.q_max;
    merge.q_min = (a.q_min < b.q_min) ? a.q_min : b.q_min;
  endfunction

  // lane masking
  always_ff @(posedge clk_i) begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (valid_i && lane_valid_i[lane]) begin
        tree_q[0][lane] <= '{
            i_max: data_i[lane].i,
            i_min: data_i[lane].i,
            q_max: data_i[lane].q,
            q_min: data_i[lane].q
        };
      end else begin
        tree_q[0][lane] <= '{i_max: Lowest, i_min: Highest, q_max: Lowest, q_min: Highest};
      end
    end
  end

  // reduction tree
  for (genvar level = 1; level <= Levels; level++) begin : g_level
    always_ff @(posedge clk_i) begin
      tree_q[level] <= tree_q[level-1];
      for (int node = 0; node < (NumLanes >> level); node++) begin
        tree_q[level][node] <= merge(tree_q[level-1][2*node], tree_q[level-1][2*node+1]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_valid_q <= '0;
      tree_last_q  <= '0;
    end else begin
      tree_valid_q <= {tree_valid_q[Levels-1:0], valid_i};
      tree_last_q  <= {tree_last_q[Levels-1:0], valid_i && last_i};
    end
  end

  // accumulation over the pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      accum_open_q  <= 1'b0;
      range_valid_o <= 1'b0;
    end else begin
      range_valid_o <= tree_valid_q[Levels] && tree_last_q[Levels];
      if (tree_valid_q[Levels]) begin
        accum_open_q <= !tree_last_q[Levels];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (tree_valid_q[Levels]) begin
      accum_q <= accum_open_q ? merge(accum_q, tree_q[Levels][0]) : tree_q[Levels][0];
    end
  end

  assign range_o = accum_q;

`ifndef SYNTHESIS
  a_range_ordered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    range_valid_o |-> range_o.i_min <= range_o.i_max && range_o.q_min <= range_o.q_max);
`endif

endmodule
