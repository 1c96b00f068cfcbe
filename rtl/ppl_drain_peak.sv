module ppl_drain_peak
  import ppl_pkg::*;
(
    input  logic                          clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                          valid_i,
    input  logic                          last_i,
    input  ppl_sample_t [BeatSamples-1:0] samples_i,
    output logic                          done_o,
    output logic        [   MagWidth-1:0] peak_o
);

  localparam int unsigned Components = 2 * BeatSamples;
  localparam int unsigned Levels = $clog2(Components);
  localparam int unsigned Stages = Levels + 1;

  typedef logic [MagWidth-1:0] magnitude_t;

  logic [Stages-1:0] valid_q;
  logic [Stages-1:0] last_q;
  magnitude_t [Components-1:0] abs_q;
  magnitude_t top;
  magnitude_t joined;
  magnitude_t running_q;

  // control pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      last_q  <= '0;
    end else begin
      valid_q <= {valid_q[Stages-2:0], valid_i};
      last_q  <= {last_q[Stages-2:0], valid_i && last_i};
    end
  end

  // magnitudes, -2^15 gives 2^15 which still fits the unsigned field
  for (genvar c = 0; c < Components; c++) begin : g_abs
    logic signed [SampleWidth-1:0] value;

    assign value = c[0] ? samples_i[c/2].q : samples_i[c/2].i;

    always_ff @(posedge clk_i) begin
      if (valid_i) begin
        abs_q[c] <= value[SampleWidth-1] ? magnitude_t'(-value) : magnitude_t'(value);
      end
    end
  end

  // compare tree, one level a stage
  for (genvar level = 0; level < Levels; level++) begin : g_level
    localparam int unsigned Width = Components >> (level + 1);

    magnitude_t [2*Width-1:0] inputs;
    magnitude_t [  Width-1:0] node_q;

    if (level == 0) begin : g_leaf
      assign inputs = abs_q;
    end else begin : g_inner
      assign inputs = g_level[level-1].node_q;
    end

    for (genvar n = 0; n < Width; n++) begin : g_node
      always_ff @(posedge clk_i) begin
        if (valid_q[level]) begin
          node_q[n] <= (inputs[2*n] > inputs[2*n+1]) ? inputs[2*n] : inputs[2*n+1];
        end
      end
    end
  end

  assign top = g_level[Levels-1].node_q[0];
  assign joined = (top > running_q) ? top : running_q;

  // running maximum, restarted after the last beat so that jobs can follow back to back
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      running_q <= '0;
      done_o    <= 1'b0;
      peak_o    <= '0;
    end else begin
      done_o <= valid_q[Stages-1] && last_q[Stages-1];
      if (valid_q[Stages-1]) begin
        running_q <= last_q[Stages-1] ? '0 : joined;
        if (last_q[Stages-1]) begin
          peak_o <= joined;
        end
      end
    end
  end

`ifndef SYNTHESIS
  a_done_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_i && last_i |-> ##(Stages + 1) done_o);
  a_done_only_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> $past(last_q[Stages-1]));
`endif

endmodule
