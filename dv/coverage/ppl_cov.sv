module ppl_cov
  import ppl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // descriptor queue
    input logic     [3:0] queue_count,
    input logic           job_valid,
    input logic           job_ready,
    input ppl_job_t       job,

    // job pipeline
    input logic                         planned_valid,
    input logic                         planned_ready,
    input ppl_planned_t                 planned,
    input logic          [SeqWidth-1:0] owed_seq,
    input logic                         loaded_valid,
    input logic                         loaded_ready,
    input ppl_loaded_t                  loaded,
    input logic                         computed_valid,
    input logic                         computed_ready,
    input ppl_computed_t                computed,
    input logic                         result_valid,
    input logic                         result_ready,
    input ppl_result_t                  result,

    // pass shifts at the butterfly input
    input logic                         pass_valid,
    input logic                         pass_first_group,
    input logic                         pass_first,
    input ppl_radix_e                   pass_radix,
    input ppl_mode_e                    pass_mode,
    input logic signed [ShiftWidth-1:0] pass_shift,

    // dma clients
    input logic                load_req_valid,
    input logic                load_req_ready,
    input ppl_dma_req_t        load_req,
    input logic                drain_req_valid,
    input logic                drain_req_ready,
    input ppl_dma_req_t        drain_req,
    input logic          [1:0] write_done_valid,
    input ppl_dma_done_t       write_done,

    // bus
    input axi_req_t axi_req,
    input axi_rsp_t axi_rsp,
    input logic     read_head_client,

    // completion
    input logic ring_full,
    input logic record_waiting,

    // stage activity
    input logic queue_busy,
    input logic plan_busy,
    input logic load_busy,
    input logic compute_busy,
    input logic drain_busy,
    input logic completion_busy
);

  typedef enum logic [1:0] {
    BeatSingle,
    BeatFirst,
    BeatMiddle,
    BeatLast
  } beat_e;

  // jobs run by compute
  logic      [SizeWidth-1:0] job_size;
  logic                      job_inverse;
  ppl_mode_e                 job_mode;
  logic                      job_pow2;
  logic                      previous_pow2;
  logic                      previous_valid;

  covergroup cg_job;
    cp_size: coverpoint job_size {
      bins n12 = {12};
      bins n24 = {24};
      bins n36 = {36};
      bins n48 = {48};
      bins n60 = {60};
      bins n72 = {72};
      bins n96 = {96};
      bins n108 = {108};
      bins n120 = {120};
      bins n128 = {128};
      bins n144 = {144};
      bins n180 = {180};
      bins n192 = {192};
      bins n216 = {216};
      bins n240 = {240};
      bins n256 = {256};
      bins n288 = {288};
      bins n300 = {300};
      bins n324 = {324};
      bins n360 = {360};
      bins n384 = {384};
      bins n432 = {432};
      bins n480 = {480};
      bins n512 = {512};
      bins n540 = {540};
      bins n576 = {576};
      bins n600 = {600};
      bins n648 = {648};
      bins n720 = {720};
      bins n768 = {768};
      bins n864 = {864};
      bins n900 = {900};
      bins n960 = {960};
      bins n972 = {972};
      bins n1024 = {1024};
      bins n1080 = {1080};
      bins n1152 = {1152};
      bins n1200 = {1200};
      bins n1296 = {1296};
      bins n1440 = {1440};
      bins n1500 = {1500};
      bins n1536 = {1536};
      bins n1620 = {1620};
      bins n1728 = {1728};
      bins n1800 = {1800};
      bins n1920 = {1920};
      bins n1944 = {1944};
      bins n2048 = {2048};
      bins n2160 = {2160};
      bins n2304 = {2304};
      bins n2400 = {2400};
      bins n2592 = {2592};
      bins n2700 = {2700};
      bins n2880 = {2880};
      bins n2916 = {2916};
      bins n3000 = {3000};
      bins n3072 = {3072};
      bins n3240 = {3240};
      bins n4096 = {4096};
    }
    cp_direction: coverpoint job_inverse {bins forward = {0}; bins inverse = {1};}
    cp_mode: coverpoint job_mode {
      bins dynamic = {ModeDynamic}; bins fixed = {ModeFixed}; bins unscaled = {ModeUnscaled};
    }
    cp_class: coverpoint job_pow2 {bins precoding = {0}; bins pow2 = {1};}
    x_size_direction: cross cp_size, cp_direction;
    x_mode_class: cross cp_mode, cp_class;
  endgroup

  // only a job that follows another in compute counts as a switch
  logic [1:0] switch_classes;

  covergroup cg_switch;
    cp_switch: coverpoint switch_classes {
      bins pow2_to_precoding = {2'b10}; bins precoding_to_pow2 = {2'b01};
    }
  endgroup

  // strides as the dma splits them
  logic                   stride_write;
  logic [StrideWidth-1:0] stride;

  covergroup cg_stride;
    cp_side: coverpoint stride_write {bins read = {0}; bins write = {1};}
    cp_stride: coverpoint stride {
      bins unit = {1}; bins packed_beats = {[2 : 4]}; bins beat_per_sample = {[5 : 65535]};
    }
    x_side_stride: cross cp_side, cp_stride;
  endgroup

  // rejected descriptors in the order of the checks
  ppl_err_e job_error;

  covergroup cg_reject;
    cp_error: coverpoint job_error {
      bins fetch = {ErrFetch};
      bins size = {ErrSize};
      bins mode = {ErrMode};
      bins schedule = {ErrSchedule};
      bins stride = {ErrStride};
      bins address = {ErrAddress};
    }
  endgroup

  // bus errors
  beat_e read_beat;
  logic read_first;
  logic fetch_error;
  logic [1:0] write_error;

  covergroup cg_read_error;
    cp_beat: coverpoint read_beat {
      bins single = {BeatSingle};
      bins first = {BeatFirst};
      bins middle = {BeatMiddle};
      bins last = {BeatLast};
    }
  endgroup

  covergroup cg_fetch_error;
    cp_fetch: coverpoint fetch_error {bins error = {1};}
  endgroup

  covergroup cg_write_error;
    cp_writer: coverpoint write_error {bins output_data = {2'b01}; bins record = {2'b10};}
  endgroup

  // fence, ring and queue
  logic fence_waited;

  covergroup cg_fence;
    cp_fence: coverpoint fence_waited {bins immediate = {0}; bins waited = {1};}
  endgroup

  covergroup cg_ring_full;
    cp_full: coverpoint ring_full {bins stalled = {1};}
  endgroup

  covergroup cg_queue;
    cp_count: coverpoint queue_count {bins count[] = {[0 : 8]};}
  endgroup

  // dynamic pass shifts
  // The load peak is at most 2^16, so a first pass shifts by -17 to -1. A later pass reads
  // words that the shift before brought to 2^15 or more, so its shift is -4 to 3 and never 1,
  // or -17 when every word is zero. The shift is held as an int because Verilator never
  // matches a single negative value against a narrow signed coverpoint.
  ppl_radix_e shift_radix;
  int         shift_value;

  covergroup cg_first_shift;
    cp_radix: coverpoint shift_radix {
      bins radix2 = {Radix2}; bins radix4 = {Radix4}; bins radix8 = {Radix8};
    }
    cp_shift: coverpoint shift_value {bins left[] = {[-17 : -1]};}
    x_radix_shift: cross cp_radix, cp_shift;
  endgroup

  covergroup cg_later_shift;
    cp_radix: coverpoint shift_radix {
      bins radix8 = {Radix8}; bins radix3 = {Radix3}; bins radix5 = {Radix5};
    }
    cp_shift: coverpoint shift_value {
      bins zero_data = {-17};
      bins left = {[-4 : -1]};
      bins none = {0};
      bins right2 = {2};
      bins right3 = {3};
    }
    x_radix_shift: cross cp_radix, cp_shift;
  endgroup

  // saturation by mode, in the passes and at the output conversion
  ppl_mode_e sat_mode;
  logic      sat_output;

  covergroup cg_saturation;
    cp_mode: coverpoint sat_mode {bins fixed = {ModeFixed}; bins unscaled = {ModeUnscaled};}
    cp_place: coverpoint sat_output {bins passes = {0}; bins output_conversion = {1};}
    x_mode_place: cross cp_mode, cp_place;
  endgroup

  // reset while a stage holds work
  logic [5:0] busy_before;

  covergroup cg_reset;
    cp_queue: coverpoint busy_before[0] {bins busy = {1};}
    cp_plan: coverpoint busy_before[1] {bins busy = {1};}
    cp_load: coverpoint busy_before[2] {bins busy = {1};}
    cp_compute: coverpoint busy_before[3] {bins busy = {1};}
    cp_drain: coverpoint busy_before[4] {bins busy = {1};}
    cp_completion: coverpoint busy_before[5] {bins busy = {1};}
  endgroup

  cg_job                        job_cov = new;
  cg_switch                     switch_cov = new;
  cg_stride                     stride_cov = new;
  cg_reject                     reject_cov = new;
  cg_read_error                 read_error_cov = new;
  cg_fetch_error                fetch_error_cov = new;
  cg_write_error                write_error_cov = new;
  cg_fence                      fence_cov = new;
  cg_ring_full                  ring_full_cov = new;
  cg_queue                      queue_cov = new;
  cg_first_shift                first_shift_cov = new;
  cg_later_shift                later_shift_cov = new;
  cg_saturation                 saturation_cov = new;
  cg_reset                      reset_cov = new;

  // pass saturation and mode of each job in flight, by seq
  ppl_mode_e                    mode_by_seq           [logic [SeqWidth-1:0]];
  logic          [SatWidth-1:0] pass_sat_by_seq       [logic [SeqWidth-1:0]];

  logic                         running = 1'b0;
  logic          [         5:0] busy_q;

  always @(posedge clk_i) begin
    running <= rst_ni;
    busy_q  <= {completion_busy, drain_busy, compute_busy, load_busy, plan_busy, queue_busy};

    // a reset that began since the last edge
    if (!rst_ni && running) begin
      busy_before = busy_q;
      reset_cov.sample();
    end

    if (!rst_ni) begin
      previous_valid = 1'b0;
      read_first = 1'b1;
      mode_by_seq.delete();
      pass_sat_by_seq.delete();
    end else begin
      queue_cov.sample();

      if (job_valid && job_ready && job.error != ErrNone) begin
        job_error = job.error;
        reject_cov.sample();
      end

      if (planned_valid && planned_ready && planned.job.fence && planned.job.error == ErrNone) begin
        fence_waited = planned.job.seq != owed_seq;
        fence_cov.sample();
      end

      if (loaded_valid && loaded_ready) begin
        job_size = loaded.plan.size;
        job_inverse = loaded.job.inverse;
        job_mode = loaded.job.mode;
        job_pow2 = loaded.job.p3 == '0 && loaded.job.p5 == '0;
        job_cov.sample();
        switch_classes = {previous_pow2, job_pow2};
        if (previous_valid) switch_cov.sample();
        previous_pow2  = job_pow2;
        previous_valid = 1'b1;
      end

      if (pass_valid && pass_first_group && pass_mode == ModeDynamic) begin
        shift_radix = pass_radix;
        shift_value = int'(pass_shift);
        if (pass_first) first_shift_cov.sample();
        else later_shift_cov.sample();
      end

      if (load_req_valid && load_req_ready) begin
        stride_write = 1'b0;
        stride = load_req.stride;
        stride_cov.sample();
      end
      if (drain_req_valid && drain_req_ready) begin
        stride_write = 1'b1;
        stride = drain_req.stride;
        stride_cov.sample();
      end

      if (axi_rsp.r_valid && axi_req.r_ready) begin
        if (axi_rsp.r.resp[1]) begin
          if (read_head_client) begin
            if (read_first) read_beat = axi_rsp.r.last ? BeatSingle : BeatFirst;
            else read_beat = axi_rsp.r.last ? BeatLast : BeatMiddle;
            read_error_cov.sample();
          end else begin
            fetch_error = 1'b1;
            fetch_error_cov.sample();
          end
        end
        read_first = axi_rsp.r.last;
      end

      if (write_done.error && write_done_valid != '0) begin
        write_error = write_done_valid;
        write_error_cov.sample();
      end

      if (ring_full && record_waiting) ring_full_cov.sample();

      if (computed_valid && computed_ready) begin
        mode_by_seq[computed.job.seq] = computed.job.mode;
        pass_sat_by_seq[computed.job.seq] = computed.sat_count;
        if (computed.sat_count != '0 && computed.job.mode != ModeDynamic) begin
          sat_mode   = computed.job.mode;
          sat_output = 1'b0;
          saturation_cov.sample();
        end
      end

      // the drain adds the output conversion's events to the count of the passes
      if (result_valid && result_ready && mode_by_seq.exists(result.seq)) begin
        if (result.sat_count != pass_sat_by_seq[result.seq] &&
            mode_by_seq[result.seq] != ModeDynamic) begin
          sat_mode   = mode_by_seq[result.seq];
          sat_output = 1'b1;
          saturation_cov.sample();
        end
        mode_by_seq.delete(result.seq);
        pass_sat_by_seq.delete(result.seq);
      end
    end
  end

endmodule

bind ppl_fft_top ppl_cov u_cov (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .queue_count(u_job_queue.fifo_count),
    .job_valid(job_valid),
    .job_ready(job_ready),
    .job(job),
    .planned_valid(planned_valid),
    .planned_ready(planned_ready),
    .planned(planned),
    .owed_seq(owed_seq),
    .loaded_valid(loaded_valid),
    .loaded_ready(loaded_ready),
    .loaded(loaded),
    .computed_valid(computed_valid),
    .computed_ready(computed_ready),
    .computed(computed),
    .result_valid(result_valid),
    .result_ready(result_ready),
    .result(result),
    .pass_valid(u_compute.stage_valid_q[PoolReadLatency]),
    .pass_first_group(u_compute.stage_q[PoolReadLatency].pass_first),
    .pass_first(u_compute.stage_q[PoolReadLatency].first_pass),
    .pass_radix(u_compute.stage_q[PoolReadLatency].radix),
    .pass_mode(u_compute.bf_side_in.mode),
    .pass_shift(u_compute.bf_side_in.shift),
    .load_req_valid(rd_req_valid[ReadLoad]),
    .load_req_ready(rd_req_ready[ReadLoad]),
    .load_req(rd_req[ReadLoad]),
    .drain_req_valid(wr_req_valid[WriteDrain]),
    .drain_req_ready(wr_req_ready[WriteDrain]),
    .drain_req(wr_req[WriteDrain]),
    .write_done_valid(wr_done_valid),
    .write_done(wr_done),
    .axi_req(axi_req_o),
    .axi_rsp(axi_rsp_i),
    .read_head_client(u_dma.u_read.head_client),
    .ring_full(u_completion.ring_full),
    .record_waiting(u_completion.token_pick || u_completion.result_pick),
    .queue_busy(queue_busy),
    .plan_busy(planned_valid),
    .load_busy(load_busy),
    .compute_busy(compute_busy),
    .drain_busy(drain_busy),
    .completion_busy(completion_busy)
);
