module ppl_formal_pool_bank
  import ppl_pkg::*;
#(
    // the ports of ppl_buffer_pool, with the load and compute writes on ports 0 and 2
    parameter int unsigned NumPoolPorts = 4,
    parameter logic [NumPoolPorts-1:0] WritePorts = 4'b0101
) (
    input logic clk_i,
    // the watched offset and the bank's position are captured while in reset
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input logic [BufferWidth-1:0] buffer_i,
    input logic [OffsetWidth-1:0] watch_i,
    // every port's buffer and its request to this bank
    input logic [NumPoolPorts-1:0][BufferWidth-1:0] port_buffer_i,
    input ppl_lane_t [NumPoolPorts-1:0] lanes_i
);

  logic [BufferWidth-1:0] buffer_q;
  logic [OffsetWidth-1:0] watch_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      buffer_q <= buffer_i;
      watch_q  <= watch_i;
    end
  end

  // design under test
  ppl_word_t rdata;

  ppl_buffer_pool_bank #(
      .NumPorts  (NumPoolPorts),
      .WritePorts(WritePorts)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .buffer_i     (buffer_q),
      .port_buffer_i(port_buffer_i),
      .lanes_i      (lanes_i),
      .rdata_o      (rdata)
  );

  // port that hits this bank
  logic      [NumPoolPorts-1:0] hit;
  logic                         hit_write;
  logic      [ OffsetWidth-1:0] hit_offset;
  ppl_word_t                    hit_data;

  always_comb begin
    hit_write  = 1'b0;
    hit_offset = '0;
    hit_data   = '0;
    for (int p = 0; p < NumPoolPorts; p++) begin
      hit[p] = lanes_i[p].valid && port_buffer_i[p] == buffer_q;
      if (hit[p]) begin
        hit_write  = WritePorts[p];
        hit_offset = lanes_i[p].offset;
        hit_data   = lanes_i[p].data;
      end
    end
  end

  // the pool never sends two ports to one bank in a cycle
  logic single_hit;

  assign single_hit = $countones(hit) <= 1;

  // last word written to the watched offset
  logic      watch_written_q;
  ppl_word_t watch_word_q;
  logic      watch_write;
  logic      watch_read;
  logic      check_q;
  ppl_word_t expected_q;

  assign watch_write = hit != '0 && hit_write && hit_offset == watch_q;
  assign watch_read  = hit != '0 && !hit_write && hit_offset == watch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_written_q <= 1'b0;
      check_q         <= 1'b0;
    end else begin
      if (watch_write) begin
        watch_written_q <= 1'b1;
      end
      check_q <= watch_read && watch_written_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (watch_write) begin
      watch_word_q <= hit_data;
    end
    expected_q <= watch_word_q;
  end

`ifdef FORMAL
  logic read_back;
  logic initialized = 1'b0;

  assign read_back = !check_q || rdata == expected_q;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
    assume (single_hit);
  end

  always_comb begin
    if (rst_ni) begin
      assert (read_back);
    end
  end
`else
  int failures = 0;
  int checks = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && check_q) begin
      checks <= checks + 1;
    end
  end

  a_single_hit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_hit)
  else failures++;

  a_read_back :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watch_read && watch_written_q |=> rdata == $past(
      watch_word_q
  ))
  else failures++;
`endif

endmodule
