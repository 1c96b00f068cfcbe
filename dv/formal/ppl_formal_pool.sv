module ppl_formal_pool
  import ppl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // claims and releases
    input logic                   load_claim_valid_i,
    input logic                   dst_claim_valid_i,
    input logic                   head_has_dst_i,
    input logic                   load_release_valid_i,
    input logic [BufferWidth-1:0] load_release_buffer_i,
    input logic                   drain_release_valid_i,
    input logic [BufferWidth-1:0] drain_release_buffer_i,

    // hand-overs between users, one bit per buffer
    input logic [NumBuffers-1:0] load_to_source_i,
    input logic [NumBuffers-1:0] source_to_destination_i,
    input logic [NumBuffers-1:0] destination_to_source_i,
    input logic [NumBuffers-1:0] destination_to_drain_i,

    output logic                  load_claim_pending_o,
    output logic                  dst_claim_pending_o,
    output logic [NumBuffers-1:0] load_held_o,
    output logic [NumBuffers-1:0] source_held_o,
    output logic [NumBuffers-1:0] destination_held_o,
    output logic [NumBuffers-1:0] drain_held_o
);

  localparam int unsigned CountWidth = $clog2(NumBuffers + 1);

  // design under test, with the lane ports idle
  logic                   load_claim_ready;
  logic [BufferWidth-1:0] load_claim_buffer;
  logic                   dst_claim_ready;
  logic [BufferWidth-1:0] dst_claim_buffer;
  logic [ NumBuffers-1:0] free;

  ppl_buffer_pool u_buffer_pool (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .load_claim_valid_i    (load_claim_valid_i),
      .load_claim_ready_o    (load_claim_ready),
      .load_claim_buffer_o   (load_claim_buffer),
      .dst_claim_valid_i     (dst_claim_valid_i),
      .dst_claim_ready_o     (dst_claim_ready),
      .dst_claim_buffer_o    (dst_claim_buffer),
      .head_has_dst_i        (head_has_dst_i),
      .load_release_valid_i  (load_release_valid_i),
      .load_release_buffer_i (load_release_buffer_i),
      .drain_release_valid_i (drain_release_valid_i),
      .drain_release_buffer_i(drain_release_buffer_i),
      .free_o                (free),
      .load_write_i          ('0),
      .compute_read_i        ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .compute_rdata_o       (),
      /* verilator lint_on PINCONNECTEMPTY */
      .compute_write_i       ('0),
      .drain_read_i          ('0),
      /* verilator lint_off PINCONNECTEMPTY */
      .drain_rdata_o         ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  // grants
  logic                  load_grant;
  logic                  dst_grant;
  logic [NumBuffers-1:0] load_granted;
  logic [NumBuffers-1:0] dst_granted;
  logic [NumBuffers-1:0] load_released;
  logic [NumBuffers-1:0] drain_released;

  assign load_grant = load_claim_valid_i && load_claim_ready;
  assign dst_grant  = dst_claim_valid_i && dst_claim_ready;

  always_comb begin
    load_granted   = '0;
    dst_granted    = '0;
    load_released  = '0;
    drain_released = '0;
    if (load_grant) begin
      load_granted[load_claim_buffer] = 1'b1;
    end
    if (dst_grant) begin
      dst_granted[dst_claim_buffer] = 1'b1;
    end
    if (load_release_valid_i) begin
      load_released[load_release_buffer_i] = 1'b1;
    end
    if (drain_release_valid_i) begin
      drain_released[drain_release_buffer_i] = 1'b1;
    end
  end

  // what each user holds
  logic [NumBuffers-1:0] load_q;
  logic [NumBuffers-1:0] source_q;
  logic [NumBuffers-1:0] destination_q;
  logic [NumBuffers-1:0] drain_q;
  logic                  load_claim_pending_q;
  logic                  dst_claim_pending_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      load_q               <= '0;
      source_q             <= '0;
      destination_q        <= '0;
      drain_q              <= '0;
      load_claim_pending_q <= 1'b0;
      dst_claim_pending_q  <= 1'b0;
    end else begin
      load_q <= (load_q & ~load_to_source_i & ~load_released) | load_granted;
      source_q <= (source_q & ~source_to_destination_i) | load_to_source_i |
          destination_to_source_i;
      destination_q <= (destination_q & ~destination_to_source_i & ~destination_to_drain_i) |
          source_to_destination_i | dst_granted;
      drain_q <= (drain_q & ~drain_released) | destination_to_drain_i;
      load_claim_pending_q <= load_claim_valid_i && !load_claim_ready;
      dst_claim_pending_q <= dst_claim_valid_i && !dst_claim_ready;
    end
  end

  assign load_claim_pending_o = load_claim_pending_q;
  assign dst_claim_pending_o  = dst_claim_pending_q;
  assign load_held_o          = load_q;
  assign source_held_o        = source_q;
  assign destination_held_o   = destination_q;
  assign drain_held_o         = drain_q;

  // user rules
  logic rules_kept;

  assign rules_kept = (!load_claim_pending_q || load_claim_valid_i) &&
      (!dst_claim_pending_q || dst_claim_valid_i) &&
      (!load_release_valid_i || load_q[load_release_buffer_i]) &&
      (!drain_release_valid_i || drain_q[drain_release_buffer_i]) &&
      ((load_to_source_i & ~load_q) == '0) && ((source_to_destination_i & ~source_q) == '0) &&
      ((destination_to_source_i & ~destination_q) == '0) &&
      ((destination_to_drain_i & ~destination_q) == '0) &&
      ((load_to_source_i & load_released) == '0) &&
      ((destination_to_source_i & destination_to_drain_i) == '0) &&
      (!head_has_dst_i || destination_q != '0);

  // every buffer has exactly one holder, the free pool included
  logic [NumBuffers-1:0] single_holder;

  always_comb begin
    for (int b = 0; b < NumBuffers; b++) begin
      single_holder[b] =
          $countones({free[b], load_q[b], source_q[b], destination_q[b], drain_q[b]}) == 1;
    end
  end

  // grant rules
  logic [CountWidth-1:0] free_count;
  logic                  load_grant_leaves_reserve;
  logic                  dst_claim_served;

  assign free_count = CountWidth'($countones(free));
  assign load_grant_leaves_reserve = !load_grant || head_has_dst_i ||
      free_count >= CountWidth'(32'(dst_grant) + 2);
  assign dst_claim_served = (free == '0) || dst_claim_ready;

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
    if (rst_ni) begin
      assume (rules_kept);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assert (single_holder == '1);
      assert (load_grant_leaves_reserve);
      assert (dst_claim_served);
    end
  end
`else
  int failures = 0;

  a_rules_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rules_kept)
  else failures++;

  a_single_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni) single_holder == '1)
  else failures++;

  a_load_grant_leaves_reserve :
  assert property (@(posedge clk_i) disable iff (!rst_ni) load_grant_leaves_reserve)
  else failures++;

  a_dst_claim_served :
  assert property (@(posedge clk_i) disable iff (!rst_ni) dst_claim_served)
  else failures++;
`endif

endmodule
