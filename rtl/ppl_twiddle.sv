module ppl_twiddle
  import ppl_pkg::*;
  import ppl_twiddle_rom_pkg::*;
(
    input  logic                                                      clk_i,
    input  logic                                                      rst_ni,
    input  ppl_table_e                                                table_i,
    input  logic         [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] index_i,
    output ppl_twiddle_t [NumTwiddlePorts-1:0]                        twiddle_o
);

  localparam int unsigned QuadrantWidth = 2;
  localparam int unsigned OctantWidth = QuadrantWidth + 1;
  localparam int unsigned OctantOffsetWidth = TwiddleIndexWidth - OctantWidth;
  localparam int unsigned AddressWidth = OctantOffsetWidth + 1;
  localparam logic [AddressWidth-1:0] OctantSpan = AddressWidth'(1 << OctantOffsetWidth);
  localparam int unsigned Table3Ports = 2;
  localparam int unsigned Table5Ports = 4;
  localparam int unsigned Table3AddressWidth = $clog2(Twiddle3Depth);
  localparam int unsigned Table5AddressWidth = $clog2(Twiddle5Depth);
  localparam logic [TwiddleIndexWidth-1:0] Table3Period = TwiddleIndexWidth'(Table3Points);
  localparam logic [TwiddleIndexWidth-1:0] Table5Period = TwiddleIndexWidth'(Table5Points);
  localparam logic [TwiddleIndexWidth-1:0] Table3Last = TwiddleIndexWidth'(Twiddle3Depth - 1);
  localparam logic [TwiddleIndexWidth-1:0] Table5Last = TwiddleIndexWidth'(Twiddle5Depth - 1);

  for (genvar port = 0; port < NumTwiddlePorts; port++) begin : gen_port
    localparam bit ServesTable3 = port < Table3Ports;
    localparam bit ServesTable5 = port < Table5Ports;

    logic [TwiddleIndexWidth-1:0] index;
    logic [QuadrantWidth-1:0] quadrant;
    logic upper;
    logic [OctantOffsetWidth-1:0] offset;
    logic fold3;
    logic fold5;
    logic [TwiddleIndexWidth-1:0] mirror3;
    logic [TwiddleIndexWidth-1:0] mirror5;
    logic [AddressWidth-1:0] address;
    logic swap;
    logic negate_re;
    logic negate_im;
    logic [AddressWidth-1:0] address_q;
    ppl_table_e table_q;
    logic swap_q;
    logic negate_re_q;
    logic negate_im_q;
    logic [TwiddleWidth-1:0] cos_value;
    logic [TwiddleWidth-1:0] sin_value;
    logic [TwiddleWidth-1:0] re_value;
    logic [TwiddleWidth-1:0] im_value;

    // fold into the stored part of the table
    assign index = index_i[port];
    assign quadrant = index[TwiddleIndexWidth-1-:QuadrantWidth];
    assign upper = index[OctantOffsetWidth];
    assign offset = index[OctantOffsetWidth-1:0];
    assign fold3 = index > Table3Last;
    assign fold5 = index > Table5Last;
    assign mirror3 = Table3Period - index;
    assign mirror5 = Table5Period - index;

    always_comb begin
      address = upper ? OctantSpan - AddressWidth'(offset) : AddressWidth'(offset);
      swap = upper ^ quadrant[0];
      negate_re = quadrant[1] ^ quadrant[0];
      negate_im = ~quadrant[1];
      if (ServesTable3 && table_i == Table729) begin
        address = AddressWidth'(fold3 ? mirror3 : index);
        swap = 1'b0;
        negate_re = 1'b0;
        negate_im = !fold3;
      end else if (ServesTable5 && table_i == Table125) begin
        address = AddressWidth'(fold5 ? mirror5 : index);
        swap = 1'b0;
        negate_re = 1'b0;
        negate_im = !fold5;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        address_q <= '0;
        table_q <= Table4096;
        swap_q <= 1'b0;
        negate_re_q <= 1'b0;
        negate_im_q <= 1'b0;
      end else begin
        address_q <= address;
        table_q <= table_i;
        swap_q <= swap;
        negate_re_q <= negate_re;
        negate_im_q <= negate_im;
      end
    end

    // table read and sign restore
    assign cos_value = TwiddleCos[address_q];
    assign sin_value = TwiddleSin[address_q];

    always_comb begin
      re_value = swap_q ? sin_value : cos_value;
      im_value = swap_q ? cos_value : sin_value;
      if (ServesTable3 && table_q == Table729) begin
        re_value = Twiddle3Cos[address_q[Table3AddressWidth-1:0]];
        im_value = Twiddle3Sin[address_q[Table3AddressWidth-1:0]];
      end else if (ServesTable5 && table_q == Table125) begin
        re_value = Twiddle5Cos[address_q[Table5AddressWidth-1:0]];
        im_value = Twiddle5Sin[address_q[Table5AddressWidth-1:0]];
      end
    end

    always_ff @(posedge clk_i) begin
      twiddle_o[port].re <= negate_re_q ? -re_value : re_value;
      twiddle_o[port].im <= negate_im_q ? -im_value : im_value;
    end

`ifndef SYNTHESIS
    localparam logic signed [TwiddleWidth-1:0] Unity = TwiddleWidth'(1 << TwiddleFracBits);

    // Only indices inside the selected table's period give a defined entry. The pipeline
    // holds arbitrary indices before its first valid group, so the range is checked only
    // behind an index that was in the domain.
    logic in_domain;
    logic [1:0] in_domain_q;

    always_comb begin
      unique case (table_i)
        Table4096: in_domain = 1'b1;
        Table729:  in_domain = ServesTable3 && index < Table3Period;
        Table125:  in_domain = ServesTable5 && index < Table5Period;
        default:   in_domain = 1'b0;
      endcase
    end

    always_ff @(posedge clk_i) begin
      in_domain_q <= {in_domain_q[0], in_domain};
    end

    a_re_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_domain_q[1] |-> twiddle_o[port].re <= Unity && twiddle_o[port].re >= -Unity);
    a_im_range :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        in_domain_q[1] |-> twiddle_o[port].im <= Unity && twiddle_o[port].im >= -Unity);
`endif
  end

endmodule
