module ppl_drain_index
  import ppl_pkg::*;
#(
    parameter int unsigned ContextWidth = 3
) (
    input  logic                                          clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input  logic                                          rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input  logic                                          job_valid_i,
    output logic                                          job_ready_o,
    // sizes, digit counts, places and the 2-group radix are read, the pass list is not
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_plan_t                                     plan_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic      [ContextWidth-1:0]                  context_i,
    output logic                                          valid_o,
    input  logic                                          ready_i,
    output logic      [ BeatSamples-1:0][  BankWidth-1:0] bank_o,
    output logic      [ BeatSamples-1:0][OffsetWidth-1:0] offset_o,
    output logic      [ContextWidth-1:0]                  context_o,
    output logic                                          last_o
);

  localparam int unsigned BeatWidth = IndexWidth - $clog2(BeatSamples);
  localparam int unsigned Terms = 1 + MaxDigits3 + MaxDigits5;
  localparam int unsigned Levels = $clog2(Terms);
  localparam int unsigned QueueDepth = 8;
  localparam int unsigned CreditWidth = $clog2(QueueDepth + 1);
  localparam int unsigned Log2Width = $bits(plan_i.n2_log2);
  localparam int unsigned FirstWidth = $bits(plan_i.first_log2);
  localparam int unsigned Count3Width = $bits(plan_i.p3);
  localparam int unsigned Count5Width = $bits(plan_i.p5);

  typedef ppl_digits3_t digits3_t;
  typedef ppl_digits5_t digits5_t;

  // what a beat carries beside its storage indices
  typedef struct packed {
    logic [Log2Width-1:0] n2_log2;
    logic [FirstWidth-1:0] first_log2;
    logic [ContextWidth-1:0] context_id;
    logic last;
  } beat_tag_t;

  typedef struct packed {
    logic [BeatSamples-1:0][BankWidth-1:0] bank;
    logic [BeatSamples-1:0][OffsetWidth-1:0] offset;
    beat_tag_t tag;
  } beat_t;

  // the fields of the plan that the counters and the tree read
  typedef struct packed {
    logic [Log2Width-1:0] n2_log2;
    logic [FirstWidth-1:0] first_log2;
    logic [Count3Width-1:0] p3;
    logic [Count5Width-1:0] p5;
    logic [MaxDigits3-1:0][IndexWidth-1:0] place3;
    logic [MaxDigits5-1:0][IndexWidth-1:0] place5;
  } index_plan_t;

  // terms left after each level of the adder tree
  function automatic int unsigned terms_at(int unsigned level);
    int unsigned count = Terms;
    for (int unsigned step = 0; step < level; step++) begin
      count = (count + 1) / 2;
    end
    return count;
  endfunction

  // four is 11 in base 3 and 4 in base 5
  localparam digits3_t FourDigits3 = {
    {(MaxDigits3 - 2) * Digit3Width{1'b0}}, Digit3Width'(1), Digit3Width'(1)
  };
  localparam digits5_t FourDigits5 = {{(MaxDigits5 - 1) * Digit5Width{1'b0}}, Digit5Width'(4)};

  // job intake, the next job starts in the cycle of the last launch
  logic                           active_q;
  logic        [   BeatWidth-1:0] beat_q;
  logic        [   BeatWidth-1:0] last_beat_q;
  logic        [ContextWidth-1:0] context_q;
  index_plan_t                    plan_q;
  index_plan_t                    plan_in;
  // the digit counts of the launched job are not read, the counters take them at start
  /* verilator lint_off UNUSEDSIGNAL */
  index_plan_t                    plan_now;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [ CreditWidth-1:0] credit_q;
  logic                           launch;
  logic                           launch_next;
  logic                           launch_first;
  logic                           launch_last;
  logic                           start;
  logic                           pop;

  assign launch_next = active_q && (credit_q != '0);
  assign launch_last = launch_next && (beat_q == last_beat_q);
  assign job_ready_o = !active_q || launch_last;
  assign start = job_valid_i && job_ready_o;
  assign pop = valid_o && ready_i;

  // An idle generator launches the first beat in the start cycle, straight from the plan. That
  // beat is never the last, because the smallest size has three beats.
  assign launch_first = start && !active_q && (credit_q != '0);
  assign launch = launch_next || launch_first;

  always_comb begin
    plan_in.n2_log2    = plan_i.n2_log2;
    plan_in.first_log2 = plan_i.first_log2;
    plan_in.p3         = plan_i.p3;
    plan_in.p5         = plan_i.p5;
    plan_in.place3     = plan_i.place3;
    plan_in.place5     = plan_i.place5;
  end

  assign plan_now = active_q ? plan_q : plan_in;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
      beat_q   <= '0;
    end else if (start) begin
      active_q <= 1'b1;
      beat_q   <= BeatWidth'(launch_first);
    end else if (launch) begin
      beat_q <= beat_q + 1'b1;
      if (launch_last) begin
        active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_beat_q <= '0;
      context_q   <= '0;
      plan_q      <= '0;
    end else if (start) begin
      last_beat_q <= BeatWidth'((plan_i.size >> $clog2(BeatSamples)) - 1'b1);
      context_q   <= context_i;
      plan_q      <= plan_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_q <= CreditWidth'(QueueDepth);
    end else if (launch && !pop) begin
      credit_q <= credit_q - 1'b1;
    end else if (pop && !launch) begin
      credit_q <= credit_q + 1'b1;
    end
  end

  // digit counters, lane j holds k = 4m + j
  logic     [ IndexWidth-1:0]                 low_mask;
  logic     [ IndexWidth-1:0]                 start_mask;
  logic     [ IndexWidth-1:0]                 base_q;
  logic     [ IndexWidth-1:0]                 base_now;
  digits3_t [BeatSamples-1:0]                 first3;
  digits5_t [BeatSamples-1:0]                 first5;
  digits5_t [BeatSamples-1:0]                 split5;
  digits3_t [BeatSamples-1:0]                 digit3_q;
  digits5_t [BeatSamples-1:0]                 digit5_q;
  logic     [ MaxDigits5-1:0][IndexWidth-1:0] triple5_q;
  logic     [ MaxDigits5-1:0][IndexWidth-1:0] place5_now;

  always_comb begin
    for (int unsigned position = 0; position < IndexWidth; position++) begin
      low_mask[position]   = position < 32'(plan_q.n2_log2);
      start_mask[position] = position < 32'(plan_i.n2_log2);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      base_q    <= '0;
      triple5_q <= '0;
    end else if (start) begin
      base_q <= launch_first ? (IndexWidth'(BeatSamples) & start_mask) : '0;
      for (int unsigned digit = 0; digit < MaxDigits5; digit++) begin
        triple5_q[digit] <= (plan_i.place5[digit] << 1) + plan_i.place5[digit];
      end
    end else if (launch) begin
      base_q <= (base_q + IndexWidth'(BeatSamples)) & low_mask;
    end
  end

  // counts and places of the launched beat
  assign base_now = active_q ? base_q : '0;

  always_comb begin
    place5_now = plan_now.place5;
    if (!active_q) begin
      place5_now[1] = plan_i.place5[0];
    end
  end

  for (genvar lane = 0; lane < BeatSamples; lane++) begin : g_counter
    always_comb begin
      first3[lane] = '0;
      first5[lane] = '0;
      for (int unsigned digit = 0; digit < 2; digit++) begin
        if (digit < 32'(plan_i.p3)) begin
          first3[lane][digit] = Digit3Width'((digit == 0) ? lane % 3 : lane / 3);
        end
      end
      if (plan_i.p5 != '0) begin
        first5[lane][0] = Digit5Width'(lane);
      end

      // The triple of a place is not registered yet for a beat launched at start, so lane 3
      // splits its digit 3 into 2 on the first place and 1 on a copy of it in the second slot.
      split5[lane] = first5[lane];
      if (first5[lane][0] == Digit5Width'(3)) begin
        split5[lane][0] = Digit5Width'(2);
        split5[lane][1] = Digit5Width'(1);
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        digit3_q[lane] <= '0;
        digit5_q[lane] <= '0;
      end else if (launch_first) begin
        digit3_q[lane] <= add_digits3(first3[lane], FourDigits3, plan_i.p3);
        digit5_q[lane] <= add_digits5(first5[lane], FourDigits5, plan_i.p5);
      end else if (start) begin
        digit3_q[lane] <= first3[lane];
        digit5_q[lane] <= first5[lane];
      end else if (launch) begin
        digit3_q[lane] <= add_digits3(digit3_q[lane], FourDigits3, plan_q.p3);
        digit5_q[lane] <= add_digits5(digit5_q[lane], FourDigits5, plan_q.p5);
      end
    end
  end

  // adder tree valids and beat tags
  logic [Levels-1:0] stage_valid_q;
  beat_tag_t [Levels-1:0] stage_tag_q;
  beat_tag_t launch_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
    end else begin
      stage_valid_q <= {stage_valid_q[Levels-2:0], launch};
    end
  end

  always_comb begin
    launch_tag.n2_log2 = plan_now.n2_log2;
    launch_tag.first_log2 = plan_now.first_log2;
    launch_tag.context_id = active_q ? context_q : context_i;
    launch_tag.last = active_q && (beat_q == last_beat_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_tag_q <= '0;
    end else begin
      stage_tag_q <= {stage_tag_q[Levels-2:0], launch_tag};
    end
  end

  // storage index and odd digit sum of each lane
  logic [BeatSamples-1:0][IndexWidth-1:0] index;
  logic [BeatSamples-1:0][ BankWidth-1:0] odd_sum;

  for (genvar lane = 0; lane < BeatSamples; lane++) begin : g_lane
    logic [IndexWidth-1:0] index_term[Terms];
    logic [BankWidth-1:0] digit_term[Terms];
    digits3_t digits3;
    digits5_t digits5;

    assign digits3 = active_q ? digit3_q[lane] : first3[lane];
    assign digits5 = active_q ? digit5_q[lane] : split5[lane];

    // place terms, a digit selects zero or a multiple of its place
    always_comb begin
      index_term[0] = base_now | IndexWidth'(lane);
      digit_term[0] = '0;
      for (int unsigned digit = 0; digit < MaxDigits3; digit++) begin
        unique case (digits3[digit])
          Digit3Width'(1): index_term[1+digit] = plan_now.place3[digit];
          Digit3Width'(2): index_term[1+digit] = plan_now.place3[digit] << 1;
          default: index_term[1+digit] = '0;
        endcase
        digit_term[1+digit] = BankWidth'(digits3[digit]);
      end
      for (int unsigned digit = 0; digit < MaxDigits5; digit++) begin
        unique case (digits5[digit])
          Digit5Width'(1): index_term[1+MaxDigits3+digit] = place5_now[digit];
          Digit5Width'(2): index_term[1+MaxDigits3+digit] = place5_now[digit] << 1;
          Digit5Width'(3): index_term[1+MaxDigits3+digit] = triple5_q[digit];
          Digit5Width'(4): index_term[1+MaxDigits3+digit] = place5_now[digit] << 2;
          default: index_term[1+MaxDigits3+digit] = '0;
        endcase
        digit_term[1+MaxDigits3+digit] = BankWidth'(digits5[digit]);
      end
    end

    // one add a stage, the odd term of a level passes through
    for (genvar level = 0; level < Levels; level++) begin : g_level
      localparam int unsigned Inputs = terms_at(level);
      localparam int unsigned Outputs = terms_at(level + 1);

      logic [IndexWidth-1:0] index_in[ Inputs];
      logic [ BankWidth-1:0] digit_in[ Inputs];
      logic [IndexWidth-1:0] index_q [Outputs];
      logic [ BankWidth-1:0] digit_q [Outputs];

      for (genvar term = 0; term < Inputs; term++) begin : g_input
        if (level == 0) begin : g_leaf
          assign index_in[term] = index_term[term];
          assign digit_in[term] = digit_term[term];
        end else begin : g_inner
          assign index_in[term] = g_level[level-1].index_q[term];
          assign digit_in[term] = g_level[level-1].digit_q[term];
        end
      end

      for (genvar term = 0; term < Outputs; term++) begin : g_node
        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            index_q[term] <= '0;
            digit_q[term] <= '0;
          end else if ((level == 0) ? launch : stage_valid_q[level-1]) begin
            if (2 * term + 1 < Inputs) begin
              index_q[term] <= index_in[2*term] + index_in[2*term+1];
              digit_q[term] <= digit_in[2*term] + digit_in[2*term+1];
            end else begin
              index_q[term] <= index_in[2*term];
              digit_q[term] <= digit_in[2*term];
            end
          end
        end
      end
    end

    assign index[lane]   = g_level[Levels-1].index_q[0];
    assign odd_sum[lane] = g_level[Levels-1].digit_q[0];
  end

  // bank and offset, passed straight on while the queue is empty
  beat_t queue_in;
  beat_t queue_out;
  beat_t beat_out;
  logic queue_valid;
  logic queue_push;
  logic queue_pop;
  // the fill level and ready are read by the assertions only
  /* verilator lint_off UNUSEDSIGNAL */
  logic queue_ready;
  logic [CreditWidth-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign valid_o = queue_valid || stage_valid_q[Levels-1];
  assign beat_out = queue_valid ? queue_out : queue_in;
  assign queue_push = stage_valid_q[Levels-1] && (queue_valid || !ready_i);
  assign queue_pop = queue_valid && ready_i;

  // the bank map reads only the 2-group fields of the plan
  ppl_plan_t map_plan;

  always_comb begin
    map_plan = '0;
    map_plan.n2_log2 = stage_tag_q[Levels-1].n2_log2;
    map_plan.first_log2 = stage_tag_q[Levels-1].first_log2;
  end

  assign queue_in.tag = stage_tag_q[Levels-1];

  for (genvar lane = 0; lane < BeatSamples; lane++) begin : g_map
    ppl_bank_map u_bank_map (
        .plan_i   (map_plan),
        .index_i  (index[lane]),
        .odd_sum_i(odd_sum[lane]),
        .bank_o   (queue_in.bank[lane]),
        .offset_o (queue_in.offset[lane])
    );
  end

  ppl_fifo #(
      .T    (beat_t),
      .Depth(QueueDepth)
  ) u_queue (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(queue_push),
      .ready_o(queue_ready),
      .data_i (queue_in),
      .valid_o(queue_valid),
      .ready_i(queue_pop),
      .data_o (queue_out),
      .count_o(queue_count)
  );

  assign bank_o    = beat_out.bank;
  assign offset_o  = beat_out.offset;
  assign context_o = beat_out.tag.context_id;
  assign last_o    = beat_out.tag.last;

`ifndef SYNTHESIS
  if (terms_at(Levels) != 1) begin : g_bad_tree
    $error("ppl_drain_index adder tree does not end on one term");
  end

  a_queue_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push |-> queue_ready);
  a_credit_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) credit_q <= CreditWidth'(QueueDepth));
  a_credits_cover_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      32'(credit_q) + 32'(queue_count) + 32'($countones(
      stage_valid_q
  )) == QueueDepth);
  a_first_not_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      launch_first |-> 32'(plan_i.size) > BeatSamples);
  a_start_after_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !active_q || launch_last);
  a_job_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_valid_i && !job_ready_o |=> job_valid_i && $stable(
      context_i
  ));
`endif

endmodule
