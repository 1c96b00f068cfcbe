module ppl_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                  clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                  rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                  flush_i,
    input  logic                  valid_i,
    output logic                  ready_o,
    input  T                      data_i,
    output logic                  valid_o,
    input  logic                  ready_i,
    output T                      data_o,
    output logic [CountWidth-1:0] count_o
);

  localparam logic [PtrWidth-1:0] LastPtr = PtrWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);

  T                      storage_q   [Depth];
  logic [  PtrWidth-1:0] write_ptr_q;
  logic [  PtrWidth-1:0] read_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign ready_o = rst_ni && (count_q != FullCount);
  assign valid_o = (count_q != '0);
  assign data_o  = storage_q[read_ptr_q];
  assign count_o = count_q;

  assign push    = valid_i && ready_o;
  assign pop     = valid_o && ready_i;

  // pointers and fill level
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
      count_q     <= '0;
    end else begin
      if (push) begin
        write_ptr_q <= (write_ptr_q == LastPtr) ? '0 : write_ptr_q + 1'b1;
      end
      if (pop) begin
        read_ptr_q <= (read_ptr_q == LastPtr) ? '0 : read_ptr_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) begin
      storage_q[write_ptr_q] <= data_i;
    end
  end

`ifndef SYNTHESIS
  if (Depth < 1) begin : g_bad_depth
    $error("ppl_fifo needs a depth of at least one");
  end

  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);

  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == FullCount) && !pop && !flush_i |=> count_q == FullCount);

  a_no_underflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0) && !push && !flush_i |=> count_q == '0);

  a_pointers_agree :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (count_q == '0) || (count_q == FullCount) |-> write_ptr_q == read_ptr_q);

  a_output_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      valid_o && !ready_i && !flush_i |=> valid_o && $stable(
      data_o
  ));
`endif

endmodule
