module ppl_compute
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        loaded_valid_i,
    output logic        loaded_ready_o,
    input  ppl_loaded_t loaded_i,

    // buffers
    output logic                         dst_claim_valid_o,
    input  logic                         dst_claim_ready_i,
    input  logic       [BufferWidth-1:0] dst_claim_buffer_i,
    output logic                         head_has_dst_o,
    output ppl_port_t                    read_o,
    // the returned lane valid bits are only checked by an assertion
    /* verilator lint_off UNUSEDSIGNAL */
    input  ppl_rdata_t                   rdata_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ppl_port_t                    write_o,

    // finished jobs
    output logic          computed_valid_o,
    input  logic          computed_ready_i,
    output ppl_computed_t computed_o,

    output logic busy_o
);

  localparam int unsigned ResultDepth = 2;
  localparam int unsigned JobCountWidth = $clog2(ResultDepth + 1);
  localparam int unsigned NumGenerators = 2;
  localparam int unsigned TwiddleStage = PoolReadLatency - TwiddleLatency;
  localparam int unsigned OutstandingWidth = 2;
  localparam int unsigned SatSumWidth = SatWidth + 1;

  typedef logic [NumLanes-1:0][IndexWidth-1:0] lane_index_t;
  typedef logic [NumLanes-1:0][BankWidth-1:0] lane_odd_sum_t;
  typedef logic [NumTwiddlePorts-1:0][TwiddleIndexWidth-1:0] twiddle_index_t;

  typedef struct packed {
    ppl_plan_t                    plan;
    ppl_pass_t                    pass;
    ppl_mode_e                    mode;
    logic [BufferWidth-1:0]       src;
    logic [BufferWidth-1:0]       dst;
    logic                         first_pass;
    logic                         last_pass;
    logic signed [ShiftWidth-1:0] load_shift;
    logic [FixedShiftWidth-1:0]   next_fixed_shift;
  } pass_ctx_t;

  typedef struct packed {
    logic [BufferWidth-1:0]               buffer;
    logic [NumLanes-1:0]                  lane_valid;
    logic [NumLanes-1:0][BankWidth-1:0]   bank;
    logic [NumLanes-1:0][OffsetWidth-1:0] offset;
    logic                                 pass_last;
    logic                                 job_last;
    logic signed [ShiftWidth-1:0]         shift;
    logic [GainWidth-1:0]                 gain;
    ppl_mode_e                            mode;
    logic [FixedShiftWidth-1:0]           next_fixed_shift;
  } side_t;

  typedef struct packed {
    side_t                      side;
    logic [BufferWidth-1:0]     src;
    logic                       first_pass;
    logic                       pass_first;
    ppl_radix_e                 radix;
    logic [StoreShiftWidth-1:0] store_shift;
    twiddle_index_t             twiddle;
  } group_t;

  typedef struct packed {
    ppl_job_t  job;
    ppl_plan_t plan;
  } track_t;

  // job in the sequencer
  logic                                   job_accept;
  logic                                   job_valid_q;
  ppl_plan_t                              job_plan_q;
  ppl_mode_e                              job_mode_q;
  logic           [      BufferWidth-1:0] job_src_q;
  logic           [      BufferWidth-1:0] job_dst_q;
  logic           [        PassWidth-1:0] job_pass_q;
  logic           [        PassWidth-1:0] job_last_pass_q;
  logic signed    [       ShiftWidth-1:0] job_shift_q;
  logic           [    JobCountWidth-1:0] jobs_q;
  logic                                   job_credit;

  // destination held for the next job
  logic                                   spare_valid_q;
  logic           [      BufferWidth-1:0] spare_q;
  logic                                   claim_q;
  logic                                   dst_claim;

  // pass arming
  logic                                   arm;
  logic                                   arm_last;
  logic                                   arm_sel_q;
  pass_ctx_t                              arm_ctx;
  pass_ctx_t                              ctx_q           [    NumGenerators];
  logic           [    NumGenerators-1:0] armed_q;
  logic           [    NumGenerators-1:0] start_q;

  // address generators
  logic           [    NumGenerators-1:0] gen_busy;
  logic           [    NumGenerators-1:0] gen_valid;
  logic           [    NumGenerators-1:0] gen_ready;
  lane_index_t                            gen_index       [    NumGenerators];
  lane_odd_sum_t                          gen_odd_sum     [    NumGenerators];
  logic           [         NumLanes-1:0] gen_lane_valid  [    NumGenerators];
  twiddle_index_t                         gen_twiddle     [    NumGenerators];
  logic           [    NumGenerators-1:0] gen_last;

  // read issue
  logic                                   issue_sel_q;
  pass_ctx_t                              issue_ctx;
  logic                                   read_gate;
  logic                                   take;
  logic                                   take_last;
  logic                                   pass_fresh_q;
  logic           [ OutstandingWidth-1:0] outstanding_q;
  logic           [        BankWidth-1:0] issue_bank      [         NumLanes];
  logic           [      OffsetWidth-1:0] issue_offset    [         NumLanes];
  group_t                                 issue_group;
  logic           [    PoolReadLatency:0] stage_valid_q;
  group_t                                 stage_q         [PoolReadLatency+1];

  // butterfly
  side_t                                  bf_side_in;
  ppl_table_e                             twiddle_table;
  ppl_twiddle_t   [  NumTwiddlePorts-1:0] twiddle;
  logic                                   bf_valid;
  ppl_word_t      [         NumLanes-1:0] bf_data;
  logic           [ButterflySatWidth-1:0] bf_sat;
  side_t                                  bf_side;

  // write side
  logic                                   last_write;
  logic                                   job_last_write;
  logic                                   peak_valid;
  logic signed    [       ShiftWidth-1:0] next_shift;
  logic signed    [       ShiftWidth-1:0] pass_shift_q;
  logic           [      SatSumWidth-1:0] sat_sum;
  logic           [         SatWidth-1:0] sat_next;
  logic           [         SatWidth-1:0] sat_q;
  logic           [         SatWidth-1:0] job_sat_q;
  logic signed    [         ExpWidth-1:0] gain_q;
  logic signed    [         ExpWidth-1:0] exponent_q;
  logic signed    [         ExpWidth-1:0] exponent_sum;
  logic                                   pass_end_q;
  logic                                   job_end_q;
  logic           [      BufferWidth-1:0] result_q;

  // job tracking and results
  // The job credit keeps both queues from overflowing, so their flow control is read
  // only by the assertions.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   track_ready;
  logic           [    JobCountWidth-1:0] track_count;
  logic                                   track_valid;
  logic                                   result_ready;
  logic                                   range_valid;
  ppl_range_t                             range;
  logic           [     RangeLatency-1:0] range_job_q;
  logic                                   result_push;
  logic                                   pending_valid_q;
  ppl_computed_t                          pending_q;
  ppl_computed_t                          pending;
  logic           [    JobCountWidth-1:0] result_count;
  /* verilator lint_on UNUSEDSIGNAL */
  track_t                                 track_in;
  track_t                                 track;
  ppl_computed_t                          result;
  logic                                   result_pop;

  // events for the performance monitor
  // These are read only through hierarchical references, so lint sees no load on them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                                   job_start;
  logic                                   pass_start;
  logic                                   pass_last_read;
  logic                                   pass_last_write;
  logic                                   job_done;
  logic                                   turnaround_wait;
  /* verilator lint_on UNUSEDSIGNAL */

  // job accept and destination
  assign job_credit = (jobs_q < JobCountWidth'(ResultDepth));
  assign loaded_ready_o = !job_valid_q && spare_valid_q && job_credit;
  assign job_accept = loaded_valid_i && loaded_ready_o;

  assign dst_claim_valid_o = claim_q;
  assign dst_claim = claim_q && dst_claim_ready_i;
  assign head_has_dst_o = spare_valid_q || job_valid_q;

  // pass arming
  assign arm = job_valid_q && !armed_q[arm_sel_q] && !gen_busy[arm_sel_q];
  assign arm_last = (job_pass_q == job_last_pass_q);

  always_comb begin
    arm_ctx                  = '0;
    arm_ctx.plan             = job_plan_q;
    arm_ctx.pass             = job_plan_q.passes[job_pass_q];
    arm_ctx.mode             = job_mode_q;
    arm_ctx.src              = job_src_q;
    arm_ctx.dst              = job_dst_q;
    arm_ctx.first_pass       = (job_pass_q == '0);
    arm_ctx.last_pass        = arm_last;
    arm_ctx.load_shift       = job_shift_q;
    arm_ctx.next_fixed_shift = job_plan_q.passes[PassWidth'(job_pass_q+1'b1)].fixed_shift;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      job_valid_q     <= 1'b0;
      job_plan_q      <= '0;
      job_mode_q      <= ModeDynamic;
      job_src_q       <= '0;
      job_dst_q       <= '0;
      job_pass_q      <= '0;
      job_last_pass_q <= '0;
      job_shift_q     <= '0;
      spare_valid_q   <= 1'b0;
      spare_q         <= '0;
      claim_q         <= 1'b0;
    end else begin
      // a destination is claimed once after reset and then handed from job to job
      claim_q <= !spare_valid_q && !job_valid_q && !dst_claim;

      if (dst_claim) begin
        spare_valid_q <= 1'b1;
        spare_q       <= dst_claim_buffer_i;
      end

      if (job_accept) begin
        job_valid_q <= 1'b1;
        job_plan_q <= loaded_i.plan;
        job_mode_q <= loaded_i.job.mode;
        job_src_q <= loaded_i.buffer;
        job_dst_q <= spare_q;
        job_pass_q <= '0;
        job_last_pass_q <= PassWidth'(loaded_i.plan.num_passes - 1'b1);
        job_shift_q <= operand_shift(
            loaded_i.job.mode, loaded_i.plan.passes[0].fixed_shift, loaded_i.peak
        );
        spare_valid_q <= 1'b0;
      end

      // The last pass's source is handed on when that pass is armed, before it is read.
      // The next job's first write to it comes a datapath latency after its first read,
      // which follows the last read of this pass.
      if (arm) begin
        job_pass_q <= job_pass_q + 1'b1;
        job_src_q  <= job_dst_q;
        job_dst_q  <= job_src_q;
        if (arm_last) begin
          job_valid_q   <= 1'b0;
          spare_valid_q <= 1'b1;
          spare_q       <= job_src_q;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      arm_sel_q <= 1'b0;
      armed_q   <= '0;
      start_q   <= '0;
      for (int unsigned g = 0; g < NumGenerators; g++) begin
        ctx_q[g] <= '0;
      end
    end else begin
      start_q <= '0;
      if (arm) begin
        arm_sel_q          <= !arm_sel_q;
        armed_q[arm_sel_q] <= 1'b1;
        start_q[arm_sel_q] <= 1'b1;
        ctx_q[arm_sel_q]   <= arm_ctx;
      end
      if (take_last) begin
        armed_q[issue_sel_q] <= 1'b0;
      end
    end
  end

  // two generators so that the next pass or job waits armed
  for (genvar g = 0; g < NumGenerators; g++) begin : g_gen
    ppl_addr_gen #(
        .Cfg(Cfg)
    ) u_addr_gen (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .start_i     (start_q[g]),
        .plan_i      (ctx_q[g].plan),
        .pass_i      (ctx_q[g].pass),
        .busy_o      (gen_busy[g]),
        .valid_o     (gen_valid[g]),
        .ready_i     (gen_ready[g]),
        .index_o     (gen_index[g]),
        .odd_sum_o   (gen_odd_sum[g]),
        .lane_valid_o(gen_lane_valid[g]),
        .twiddle_o   (gen_twiddle[g]),
        .last_o      (gen_last[g])
    );

    assign gen_ready[g] = (issue_sel_q == 1'(g)) && read_gate;
  end

  // read gate
  // A later pass takes its first group in the cycle of the last write of the pass before,
  // so its first read is issued one cycle after that write. The turnaround from last read
  // to first read is then PoolReadLatency + ButterflyLatency + 1 cycles (14 at present).
  assign issue_ctx = ctx_q[issue_sel_q];
  assign read_gate = issue_ctx.first_pass || (outstanding_q == '0) ||
      ((outstanding_q == OutstandingWidth'(1)) && last_write);
  assign take = gen_valid[issue_sel_q] && read_gate;
  assign take_last = take && gen_last[issue_sel_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_sel_q   <= 1'b0;
      pass_fresh_q  <= 1'b1;
      outstanding_q <= '0;
    end else begin
      if (take) begin
        pass_fresh_q <= take_last;
      end
      if (take_last) begin
        issue_sel_q <= !issue_sel_q;
      end
      if (take_last && !last_write) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (!take_last && last_write) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // bank and offset
  for (genvar l = 0; l < NumLanes; l++) begin : g_lane
    ppl_bank_map u_bank_map (
        .plan_i   (issue_ctx.plan),
        .index_i  (gen_index[issue_sel_q][l]),
        .odd_sum_i(gen_odd_sum[issue_sel_q][l]),
        .bank_o   (issue_bank[l]),
        .offset_o (issue_offset[l])
    );
  end

  always_comb begin
    issue_group                 = '0;
    issue_group.side.buffer     = issue_ctx.dst;
    issue_group.side.lane_valid = gen_lane_valid[issue_sel_q];
    for (int unsigned l = 0; l < NumLanes; l++) begin
      issue_group.side.bank[l]   = issue_bank[l];
      issue_group.side.offset[l] = issue_offset[l];
    end
    issue_group.side.pass_last        = gen_last[issue_sel_q];
    issue_group.side.job_last         = gen_last[issue_sel_q] && issue_ctx.last_pass;
    issue_group.side.shift            = issue_ctx.load_shift;
    issue_group.side.gain             = issue_ctx.pass.gain;
    issue_group.side.mode             = issue_ctx.mode;
    issue_group.side.next_fixed_shift = issue_ctx.next_fixed_shift;
    issue_group.src                   = issue_ctx.src;
    issue_group.first_pass            = issue_ctx.first_pass;
    issue_group.pass_first            = pass_fresh_q;
    issue_group.radix                 = issue_ctx.pass.radix;
    issue_group.store_shift           = issue_ctx.pass.store_shift;
    issue_group.twiddle               = gen_twiddle[issue_sel_q];
  end

  // read pipeline
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_valid_q <= '0;
      for (int unsigned s = 0; s <= PoolReadLatency; s++) begin
        stage_q[s] <= '0;
      end
    end else begin
      stage_valid_q <= {stage_valid_q[PoolReadLatency-1:0], take};
      if (take) begin
        stage_q[0] <= issue_group;
      end
      for (int unsigned s = 1; s <= PoolReadLatency; s++) begin
        stage_q[s] <= stage_q[s-1];
      end
    end
  end

  always_comb begin
    read_o        = '0;
    read_o.buffer = stage_q[0].src;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      read_o.lanes[l].valid  = stage_valid_q[0] && stage_q[0].side.lane_valid[l];
      read_o.lanes[l].bank   = stage_q[0].side.bank[l];
      read_o.lanes[l].offset = stage_q[0].side.offset[l];
    end
  end

  // twiddles meet the read data
  always_comb begin
    unique case (stage_q[TwiddleStage].radix)
      Radix3:  twiddle_table = Table729;
      Radix5:  twiddle_table = Table125;
      default: twiddle_table = Table4096;
    endcase
  end

  ppl_twiddle u_twiddle (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .table_i  (twiddle_table),
      .index_i  (stage_q[TwiddleStage].twiddle),
      .twiddle_o(twiddle)
  );

  // butterfly
  // The shift of a later pass is taken here rather than at the read, because the peak
  // of the pass before is known only one cycle after its last write.
  always_comb begin
    bf_side_in = stage_q[PoolReadLatency].side;
    if (!stage_q[PoolReadLatency].first_pass) begin
      bf_side_in.shift = pass_shift_q;
    end
  end

  ppl_butterfly #(
      .side_t(side_t)
  ) u_butterfly (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (stage_valid_q[PoolReadLatency]),
      .lane_valid_i (bf_side_in.lane_valid),
      .radix_i      (stage_q[PoolReadLatency].radix),
      .shift_i      (bf_side_in.shift),
      .store_shift_i(stage_q[PoolReadLatency].store_shift),
      .data_i       (rdata_i.data),
      .twiddle_i    (twiddle),
      .side_i       (bf_side_in),
      .valid_o      (bf_valid),
      .data_o       (bf_data),
      .sat_o        (bf_sat),
      .side_o       (bf_side)
  );

  // pool write
  always_comb begin
    write_o        = '0;
    write_o.buffer = bf_side.buffer;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      write_o.lanes[l].valid  = bf_valid && bf_side.lane_valid[l];
      write_o.lanes[l].bank   = bf_side.bank[l];
      write_o.lanes[l].offset = bf_side.offset[l];
      write_o.lanes[l].data   = bf_data[l];
    end
  end

  assign last_write = bf_valid && bf_side.pass_last;
  assign job_last_write = bf_valid && bf_side.job_last;

  // pass peak and next shift
  ppl_bfp u_bfp (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (bf_valid),
      .lane_valid_i (bf_side.lane_valid),
      .data_i       (bf_data),
      .last_i       (bf_side.pass_last),
      .mode_i       (bf_side.mode),
      .fixed_shift_i(bf_side.next_fixed_shift),
      .peak_valid_o (peak_valid),
      .shift_o      (next_shift)
  );

  // range of each pass, the final one sets the drain's output shift
  ppl_bfp_range u_range (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .valid_i      (bf_valid),
      .lane_valid_i (bf_side.lane_valid),
      .data_i       (bf_data),
      .last_i       (bf_side.pass_last),
      .range_valid_o(range_valid),
      .range_o      (range)
  );

  // exponent and saturation count
  assign sat_sum = SatSumWidth'(sat_q) + SatSumWidth'(bf_sat);
  assign sat_next = sat_sum[SatWidth] ? '1 : sat_sum[SatWidth-1:0];
  assign exponent_sum = exponent_q + gain_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_shift_q <= '0;
      sat_q        <= '0;
      job_sat_q    <= '0;
      gain_q       <= '0;
      exponent_q   <= '0;
      pass_end_q   <= 1'b0;
      job_end_q    <= 1'b0;
      result_q     <= '0;
    end else begin
      pass_end_q <= last_write;
      job_end_q  <= job_last_write;

      if (peak_valid) begin
        pass_shift_q <= next_shift;
      end

      if (bf_valid) begin
        sat_q <= job_last_write ? '0 : sat_next;
      end
      if (job_last_write) begin
        job_sat_q <= sat_next;
        result_q  <= bf_side.buffer;
      end

      if (last_write) begin
        gain_q <= ExpWidth'(bf_side.shift) + ExpWidth'(signed'({1'b0, bf_side.gain}));
      end
      if (pass_end_q) begin
        exponent_q <= job_end_q ? '0 : exponent_sum;
      end
    end
  end

  // jobs in flight
  assign track_in.job  = loaded_i.job;
  assign track_in.plan = loaded_i.plan;

  ppl_fifo #(
      .T    (track_t),
      .Depth(ResultDepth)
  ) u_track_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(job_accept),
      .ready_o(track_ready),
      .data_i (track_in),
      .valid_o(track_valid),
      .ready_i(job_end_q),
      .data_o (track),
      .count_o(track_count)
  );

  always_comb begin
    result           = '0;
    result.job       = track.job;
    result.plan      = track.plan;
    result.buffer    = result_q;
    result.exponent  = exponent_sum;
    result.sat_count = job_sat_q;
  end

  // the finished job waits here until the range of its last pass has settled
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      range_job_q     <= '0;
      pending_valid_q <= 1'b0;
      pending_q       <= '0;
    end else begin
      range_job_q <= {range_job_q[RangeLatency-2:0], job_last_write};
      if (job_end_q) begin
        pending_valid_q <= 1'b1;
        pending_q       <= result;
      end else if (result_push) begin
        pending_valid_q <= 1'b0;
      end
    end
  end

  assign result_push = range_valid && range_job_q[RangeLatency-1];

  always_comb begin
    pending       = pending_q;
    pending.range = range;
  end

  // the write side never waits, so a job starts only with room for its result
  ppl_fifo #(
      .T    (ppl_computed_t),
      .Depth(ResultDepth)
  ) u_result_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .valid_i(result_push),
      .ready_o(result_ready),
      .data_i (pending),
      .valid_o(computed_valid_o),
      .ready_i(computed_ready_i),
      .data_o (computed_o),
      .count_o(result_count)
  );

  assign result_pop = computed_valid_o && computed_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      jobs_q <= '0;
    end else if (job_accept && !result_pop) begin
      jobs_q <= jobs_q + 1'b1;
    end else if (!job_accept && result_pop) begin
      jobs_q <= jobs_q - 1'b1;
    end
  end

  assign busy_o = (jobs_q != '0);

  // events
  assign job_start = pass_start && stage_q[0].first_pass;
  assign pass_start = stage_valid_q[0] && stage_q[0].pass_first;
  assign pass_last_read = stage_valid_q[0] && stage_q[0].side.pass_last;
  assign pass_last_write = last_write;
  assign job_done = job_end_q;
  assign turnaround_wait = gen_valid[issue_sel_q] && !read_gate;

`ifndef SYNTHESIS
  logic [NumLanes-1:0] read_valid;
  logic [NumLanes-1:0] write_valid;

  always_comb begin
    for (int unsigned l = 0; l < NumLanes; l++) begin
      read_valid[l]  = read_o.lanes[l].valid;
      write_valid[l] = write_o.lanes[l].valid;
    end
  end

  a_loaded_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      loaded_valid_i && !loaded_ready_o |=> loaded_valid_i && $stable(
      loaded_i
  ));

  a_claim_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dst_claim_valid_o && !dst_claim_ready_i |=> dst_claim_valid_o);

  a_computed_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      computed_valid_o && !computed_ready_i |=> computed_valid_o && $stable(
      computed_o
  ));

  a_destination_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) head_has_dst_o |=> head_has_dst_o);

  a_shift_settled :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_valid |-> !(stage_valid_q[PoolReadLatency] && !stage_q[PoolReadLatency].first_pass));

  a_job_has_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_accept |-> loaded_i.plan.num_passes != '0);

  a_job_buffers_differ :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      job_accept |-> loaded_i.buffer != spare_q);

  a_start_idle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (start_q & gen_busy) == '0);

  a_valid_when_armed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (gen_valid & ~armed_q) == '0);

  a_outstanding_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q != '1);

  a_write_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni) last_write |-> outstanding_q != '0);

  a_track_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_accept |-> track_ready);

  a_result_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_q |-> track_valid);

  a_push_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push |-> result_ready);

  a_push_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_push |-> pending_valid_q);

  a_pending_single :
  assert property (@(posedge clk_i) disable iff (!rst_ni) job_end_q |-> !pending_valid_q);

  a_peak_with_done :
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_end_q |-> peak_valid);

  a_rdata_lanes :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      rdata_i.valid == (stage_valid_q[PoolReadLatency] ? bf_side_in.lane_valid : '0));

  a_ports_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (read_valid != '0) && (write_valid != '0) |-> read_o.buffer != write_o.buffer);

  a_read_never_dst :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_valid != '0 |-> read_o.buffer != stage_q[0].side.buffer);

  a_read_banks_distinct :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid != '0 |-> banks_distinct(
      read_o.lanes
  ));

  a_jobs_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_q <= JobCountWidth'(ResultDepth));

  a_jobs_counted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) jobs_q == track_count + result_count + pending_valid_q);

  function automatic logic banks_distinct(input ppl_lane_t [NumLanes-1:0] lanes);
    logic [NumBanks-1:0] used;
    used = '0;
    banks_distinct = 1'b1;
    for (int unsigned l = 0; l < NumLanes; l++) begin
      if (lanes[l].valid) begin
        if (used[lanes[l].bank]) begin
          banks_distinct = 1'b0;
        end
        used[lanes[l].bank] = 1'b1;
      end
    end
  endfunction
`endif

endmodule
