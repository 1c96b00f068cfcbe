module ppl_load_window
  import ppl_pkg::*;
#(
    parameter int unsigned Rows = 16,
    parameter int unsigned ContextWidth = 1,
    parameter int unsigned CountWidth = $clog2(Rows + 1)
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // one beat a cycle at most, lanes without valid take a row all the same
    input logic                         entry_valid_i,
    input logic      [ BufferWidth-1:0] entry_buffer_i,
    input logic      [ContextWidth-1:0] entry_ctx_i,
    input logic                         entry_last_i,
    input logic                         entry_fail_i,
    input ppl_lane_t [ BeatSamples-1:0] entry_lanes_i,

    output ppl_port_t                    write_o,
    output logic                         retire_valid_o,
    output logic      [ContextWidth-1:0] retire_ctx_o,
    output logic                         retire_last_o,
    output logic                         retire_fail_o
);

  localparam int unsigned Slots = Rows * BeatSamples;

  typedef struct packed {
    logic [BufferWidth-1:0] buffer;
    logic [ContextWidth-1:0] ctx;
    logic last;
    logic fail;
    ppl_lane_t [BeatSamples-1:0] lanes;
  } row_t;

  row_t [Rows-1:0] rows_q;
  logic [CountWidth-1:0] count_q;

  // every earlier bit clear
  function automatic logic [Slots-1:0] first_one(logic [Slots-1:0] bits);
    logic [Slots-1:0] earlier;
    earlier = bits << 1;
    for (int span = 1; span < Slots; span = span * 2) begin
      earlier = earlier | (earlier << span);
    end
    return bits & ~earlier;
  endfunction

  // requests per bank, row 0 is the oldest
  // Only rows of the head row's buffer take part, because the write port names one buffer.
  logic [NumBanks-1:0][Slots-1:0] request;
  logic [NumBanks-1:0][Slots-1:0] pick;

  always_comb begin
    request = '0;
    for (int r = 0; r < Rows; r++) begin
      for (int j = 0; j < BeatSamples; j++) begin
        if (CountWidth'(r) < count_q && rows_q[r].buffer == rows_q[0].buffer &&
            rows_q[r].lanes[j].valid) begin
          request[rows_q[r].lanes[j].bank][r*BeatSamples+j] = 1'b1;
        end
      end
    end
    for (int b = 0; b < NumBanks; b++) begin
      pick[b] = first_one(request[b]);
    end
  end

  // oldest word of each bank to its own lane
  ppl_port_t write_d;
  logic [Slots-1:0] taken;

  always_comb begin
    write_d = '0;
    write_d.buffer = rows_q[0].buffer;
    taken = '0;
    for (int b = 0; b < NumBanks; b++) begin
      taken = taken | pick[b];
      for (int r = 0; r < Rows; r++) begin
        for (int j = 0; j < BeatSamples; j++) begin
          if (pick[b][r*BeatSamples+j]) begin
            write_d.lanes[b] = write_d.lanes[b] | rows_q[r].lanes[j];
          end
        end
      end
    end
  end

  // clear written words, retire an empty head row, append the entry
  row_t [Rows-1:0] rows_left;
  row_t [Rows-1:0] rows_d;
  logic head_done;
  logic [CountWidth-1:0] insert;
  logic [CountWidth-1:0] count_d;

  always_comb begin
    rows_left = rows_q;
    for (int r = 0; r < Rows; r++) begin
      for (int j = 0; j < BeatSamples; j++) begin
        if (taken[r*BeatSamples+j]) begin
          rows_left[r].lanes[j].valid = 1'b0;
        end
      end
    end

    head_done = 1'b0;
    if (count_q != '0) begin
      head_done = 1'b1;
      for (int j = 0; j < BeatSamples; j++) begin
        if (rows_left[0].lanes[j].valid) begin
          head_done = 1'b0;
        end
      end
    end

    rows_d = rows_left;
    if (head_done) begin
      for (int r = 0; r < Rows - 1; r++) begin
        rows_d[r] = rows_left[r+1];
      end
      rows_d[Rows-1] = '0;
    end

    insert = head_done ? count_q - 1'b1 : count_q;
    for (int r = 0; r < Rows; r++) begin
      if (entry_valid_i && CountWidth'(r) == insert) begin
        rows_d[r].buffer = entry_buffer_i;
        rows_d[r].ctx = entry_ctx_i;
        rows_d[r].last = entry_last_i;
        rows_d[r].fail = entry_fail_i;
        rows_d[r].lanes = entry_lanes_i;
      end
    end

    count_d = count_q + CountWidth'(entry_valid_i) - CountWidth'(head_done);
  end

  ppl_port_t write_q;
  logic retire_valid_q;
  logic [ContextWidth-1:0] retire_ctx_q;
  logic retire_last_q;
  logic retire_fail_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_q         <= '0;
      count_q        <= '0;
      write_q        <= '0;
      retire_valid_q <= 1'b0;
      retire_ctx_q   <= '0;
      retire_last_q  <= 1'b0;
      retire_fail_q  <= 1'b0;
    end else begin
      rows_q         <= rows_d;
      count_q        <= count_d;
      write_q        <= write_d;
      retire_valid_q <= head_done;
      retire_ctx_q   <= rows_q[0].ctx;
      retire_last_q  <= rows_q[0].last;
      retire_fail_q  <= rows_q[0].fail;
    end
  end

  assign write_o        = write_q;
  assign retire_valid_o = retire_valid_q;
  assign retire_ctx_o   = retire_ctx_q;
  assign retire_last_o  = retire_last_q;
  assign retire_fail_o  = retire_fail_q;

`ifndef SYNTHESIS
  // the caller keeps a free row for every beat it accepts
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      entry_valid_i |-> (count_q < CountWidth'(Rows)) || head_done);
  a_count_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Rows));

  // one word per bank, and only words of one buffer
  for (genvar b = 0; b < NumBanks; b++) begin : g_lane_check
    a_lane_bank :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        write_o.lanes[b].valid |-> write_o.lanes[b].bank == BankWidth'(b));
  end
`endif

endmodule
