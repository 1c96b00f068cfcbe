module ppl_twiddle
  import ppl_pkg::*;
  import ppl_twiddle_rom_pkg::*;
(
    input  logic                                                      clk_i,
    // the reset only qualifies assertions because the unit holds no control state
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                                                      rst_ni,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] index_i,
    output ppl_twiddle_t [NumTwiddlePorts-1:0]                        twiddle_o
);

  localparam int unsigned OctantOffsetWidth = TwiddleIndexWidth - 3;
  localparam int unsigned AddressWidth = OctantOffsetWidth + 1;
  localparam logic [AddressWidth-1:0] OctantSpan = AddressWidth'(1 << OctantOffsetWidth);

  for (genvar port = 0; port < NumTwiddlePorts; port++) begin : gen_port
    logic [1:0] quadrant;
    logic upper;
    logic [OctantOffsetWidth-1:0] offset;
    logic [AddressWidth-1:0] address_q;
    logic swap_q;
    logic negate_re_q;
    logic negate_im_q;
    logic [TwiddleWidth-1:0] cos_value;
    logic [TwiddleWidth-1:0] sin_value;
    logic [TwiddleWidth-1:0] re_magnitude;
    logic [TwiddleWidth-1:0] im_magnitude;

    // fold into the first octant
    assign quadrant = index_i[port][TwiddleIndexWidth-1-:2];
    assign upper = index_i[port][OctantOffsetWidth];
    assign offset = index_i[port][OctantOffsetWidth-1:0];

    always_ff @(posedge clk_i) begin
      address_q <= upper ? OctantSpan - AddressWidth'(offset) : AddressWidth'(offset);
      swap_q <= upper ^ quadrant[0];
      negate_re_q <= quadrant[1] ^ quadrant[0];
      negate_im_q <= ~quadrant[1];
    end

    // table read and quadrant restore
    assign cos_value = TwiddleCos[address_q];
    assign sin_value = TwiddleSin[address_q];
    assign re_magnitude = swap_q ? sin_value : cos_value;
    assign im_magnitude = swap_q ? cos_value : sin_value;

    always_ff @(posedge clk_i) begin
      twiddle_o[port].re <= negate_re_q ? -re_magnitude : re_magnitude;
      twiddle_o[port].im <= negate_im_q ? -im_magnitude : im_magnitude;
    end

`ifndef SYNTHESIS
    localparam logic signed [TwiddleWidth-1:0] Unity = TwiddleWidth'(1 << TwiddleFracBits);

    a_re_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        twiddle_o[port].re <= Unity && twiddle_o[port].re >= -Unity);
    a_im_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        twiddle_o[port].im <= Unity && twiddle_o[port].im >= -Unity);
`endif
  end

endmodule
