module ppl_tb_perf_monitor
  import ppl_pkg::*;
  import ppl_tests_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input ppl_regs_cfg_t                    cfg,
    input logic                             pass_start,
    input logic                             pass_last_read,
    input logic                             job_start,
    input logic           [PerfReaders-1:0] rd_req_valid,
    input logic           [PerfReaders-1:0] rd_req_ready,
    input ppl_dma_req_t   [PerfReaders-1:0] rd_req,
    input logic           [PerfReaders-1:0] rd_data_valid,
    input logic           [PerfReaders-1:0] rd_data_ready,
    input ppl_dma_rdata_t                   rd_data,
    input logic           [PerfWriters-1:0] wr_req_valid,
    input logic           [PerfWriters-1:0] wr_req_ready,
    input logic           [PerfWriters-1:0] wr_data_valid,
    input logic           [PerfWriters-1:0] wr_data_ready,
    input ppl_dma_wdata_t [PerfWriters-1:0] wr_data,
    input logic           [PerfWriters-1:0] wr_done_valid,
    input logic                             planned_valid,
    input logic                             planned_ready,
    input ppl_planned_t                     planned,
    input logic                             load_claim_valid,
    input logic                             load_claim_ready,
    input logic                             loaded_valid_i,
    input logic                             loaded_ready_o,
    input ppl_loaded_t                      loaded,
    input logic                             computed_valid,
    input logic                             computed_ready,
    input ppl_computed_t                    computed,
    input logic                             drain_release_valid
);

  localparam int TurnaroundBudget = 15;
  localparam int JobLead = 8;
  localparam int unsigned DescriptorBeats = 2;

  longint cycle;
  longint last_read_cycle;
  bit     last_read_seen;
  longint accept_cycle;
  int     turnaround_min = 1 << 30;
  int     turnaround_max;
  int     turnaround_count;
  int     job_gap_max;
  int     job_gap_count;
  int     violations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_read_seen <= 1'b0;
      accept_cycle   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (loaded_valid_i && loaded_ready_o) accept_cycle <= cycle;

      // a job taken by compute the address generator's lead time ahead must follow at once
      if (pass_start && last_read_seen) begin
        if (!job_start) begin
          turnaround_min   <= (int'(cycle - last_read_cycle) < turnaround_min) ?
              int'(cycle - last_read_cycle) : turnaround_min;
          turnaround_max   <= (int'(cycle - last_read_cycle) > turnaround_max) ?
              int'(cycle - last_read_cycle) : turnaround_max;
          turnaround_count <= turnaround_count + 1;
          if (cycle - last_read_cycle > TurnaroundBudget) violations <= violations + 1;
        end else if (accept_cycle + JobLead <= last_read_cycle) begin
          job_gap_max   <= (int'(cycle - last_read_cycle) > job_gap_max) ?
              int'(cycle - last_read_cycle) : job_gap_max;
          job_gap_count <= job_gap_count + 1;
          if (cycle - last_read_cycle > 1) violations <= violations + 1;
        end
      end

      if (pass_last_read) begin
        last_read_cycle <= cycle;
        last_read_seen  <= 1'b1;
      end
    end
  end

  // per-job timeline
  // Stamps count every edge from time zero, as the testbench cycle counter does. The count
  // read here is the one before this edge, so one is added to match the bus monitor.
  longint unsigned edges = 0;
  always @(posedge clk_i) edges <= edges + 1;

  bit [RingIndexWidth-1:0] fetch_requested;
  bit [RingIndexWidth-1:0] fetch_arrived;
  int unsigned fetch_beats;
  bit [RingIndexWidth-1:0] claim_queue[$];
  bit [RingIndexWidth-1:0] load_request_queue[$];
  bit [RingIndexWidth-1:0] load_data_queue[$];
  bit load_first_beat = 1'b1;
  bit loaded_seen;
  bit computed_seen;
  bit [RingIndexWidth-1:0] read_queue[$];
  int unsigned pass_queue[$];
  bit [RingIndexWidth-1:0] read_job;
  int unsigned passes_left;
  bit [RingIndexWidth-1:0] drain_request_queue[$];
  bit [RingIndexWidth-1:0] drain_data_queue[$];
  bit [RingIndexWidth-1:0] drain_done_queue[$];
  bit [RingIndexWidth-1:0] release_queue[$];
  bit drain_first_beat = 1'b1;
  longint unsigned record_request_queue[$];
  bit [RingIndexWidth-1:0] record_done_queue[$];
  ppl_cpl_t record;

  function automatic void mark(bit [RingIndexWidth-1:0] index, ppl_perf_event_e kind);
    ppl_perf_timeline::mark(index, kind, edges + 1);
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_requested = '0;
      fetch_arrived = '0;
      fetch_beats = 0;
      claim_queue.delete();
      load_request_queue.delete();
      load_data_queue.delete();
      load_first_beat = 1'b1;
      loaded_seen = 1'b0;
      computed_seen = 1'b0;
      read_queue.delete();
      pass_queue.delete();
      passes_left = 0;
      drain_request_queue.delete();
      drain_data_queue.delete();
      drain_done_queue.delete();
      release_queue.delete();
      drain_first_beat = 1'b1;
      record_request_queue.delete();
      record_done_queue.delete();
    end else begin
      // descriptor fetch
      if (cfg.dring_clear) begin
        fetch_requested = '0;
        fetch_arrived = '0;
        fetch_beats = 0;
      end
      if (rd_req_valid[PerfReadDescriptor] && rd_req_ready[PerfReadDescriptor]) begin
        for (int k = 0; k < int'(rd_req[PerfReadDescriptor].beats) / DescriptorBeats; k++) begin
          mark(fetch_requested, PerfFetchRequest);
          fetch_requested++;
        end
      end
      if (rd_data_valid[PerfReadDescriptor] && rd_data_ready[PerfReadDescriptor]) begin
        fetch_beats++;
        if (fetch_beats == DescriptorBeats) begin
          mark(fetch_arrived, PerfFetchData);
          fetch_arrived++;
          fetch_beats = 0;
        end
      end

      // load
      if (planned_valid && planned_ready) begin
        mark(planned.job.desc_index, PerfLoadAccept);
        if (planned.job.error == ErrNone) begin
          claim_queue.push_back(planned.job.desc_index);
          load_request_queue.push_back(planned.job.desc_index);
          load_data_queue.push_back(planned.job.desc_index);
        end
      end
      if (load_claim_valid && load_claim_ready && claim_queue.size() > 0)
        mark(claim_queue.pop_front(), PerfClaim);
      if (rd_req_valid[PerfReadLoad] && rd_req_ready[PerfReadLoad] && load_request_queue.size() > 0)
        mark(load_request_queue.pop_front(), PerfLoadRequest);
      if (rd_data_valid[PerfReadLoad] && rd_data_ready[PerfReadLoad] &&
          load_data_queue.size() > 0) begin
        if (load_first_beat) mark(load_data_queue[0], PerfLoadFirstBeat);
        load_first_beat = rd_data.last;
        if (rd_data.last) mark(load_data_queue.pop_front(), PerfLoadLastBeat);
      end
      if (loaded_valid_i && !loaded_seen) mark(loaded.job.desc_index, PerfLoaded);
      loaded_seen = loaded_valid_i && !loaded_ready_o;

      // compute, the read side runs one job at a time
      if (loaded_valid_i && loaded_ready_o) begin
        mark(loaded.job.desc_index, PerfComputeStart);
        read_queue.push_back(loaded.job.desc_index);
        pass_queue.push_back(int'(loaded.plan.num_passes));
      end
      if (job_start && read_queue.size() > 0) begin
        read_job = read_queue.pop_front();
        passes_left = pass_queue.pop_front();
        mark(read_job, PerfReadStart);
      end
      if (pass_last_read && passes_left > 0) begin
        passes_left--;
        if (passes_left == 0) mark(read_job, PerfReadEnd);
      end
      if (computed_valid && !computed_seen) mark(computed.job.desc_index, PerfComputed);
      computed_seen = computed_valid && !computed_ready;

      // drain
      if (computed_valid && computed_ready) begin
        mark(computed.job.desc_index, PerfDrainStart);
        drain_request_queue.push_back(computed.job.desc_index);
        drain_data_queue.push_back(computed.job.desc_index);
        drain_done_queue.push_back(computed.job.desc_index);
        release_queue.push_back(computed.job.desc_index);
      end
      if (wr_req_valid[PerfWriteDrain] &&
          wr_req_ready[PerfWriteDrain] && drain_request_queue.size() > 0)
        mark(drain_request_queue.pop_front(), PerfDrainRequest);
      if (wr_data_valid[PerfWriteDrain] &&
          wr_data_ready[PerfWriteDrain] && drain_data_queue.size() > 0) begin
        if (drain_first_beat) mark(drain_data_queue[0], PerfDrainFirstBeat);
        drain_first_beat = wr_data[PerfWriteDrain].last;
        if (wr_data[PerfWriteDrain].last) mark(drain_data_queue.pop_front(), PerfDrainLastBeat);
      end
      if (drain_release_valid && release_queue.size() > 0)
        mark(release_queue.pop_front(), PerfRelease);
      if (wr_done_valid[PerfWriteDrain] && drain_done_queue.size() > 0)
        mark(drain_done_queue.pop_front(), PerfDrainDone);

      // completion
      if (wr_req_valid[PerfWriteRecord] && wr_req_ready[PerfWriteRecord])
        record_request_queue.push_back(edges + 1);
      if (wr_data_valid[PerfWriteRecord] && wr_data_ready[PerfWriteRecord]) begin
        record = wr_data[PerfWriteRecord].data;
        if (record_request_queue.size() > 0)
          ppl_perf_timeline::mark(record.desc_index, PerfRecordRequest,
                                  record_request_queue.pop_front());
        mark(record.desc_index, PerfRecordBeat);
        record_done_queue.push_back(record.desc_index);
      end
      if (wr_done_valid[PerfWriteRecord] && record_done_queue.size() > 0)
        mark(record_done_queue.pop_front(), PerfRecordDone);
    end
  end

  final begin
    if (turnaround_count > 0) begin
      $display("perf turnaround: %0d to %0d cycles from last read to first read over %0d passes",
               turnaround_min, turnaround_max, turnaround_count);
      $display(
          "perf job boundary: at most %0d cycles over %0d boundaries with the next job already in compute",
          job_gap_max, job_gap_count);
      $display("perf budget: %0d violations (turnaround over %0d cycles or a gap between jobs)",
               violations, TurnaroundBudget);
    end
  end

endmodule

bind ppl_fft_top ppl_tb_perf_monitor u_perf_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .cfg(regs_cfg),
    .pass_start(u_compute.pass_start),
    .pass_last_read(u_compute.pass_last_read),
    .job_start(u_compute.job_start),
    .rd_req_valid(rd_req_valid),
    .rd_req_ready(rd_req_ready),
    .rd_req(rd_req),
    .rd_data_valid(rd_data_valid),
    .rd_data_ready(rd_data_ready),
    .rd_data(rd_data),
    .wr_req_valid(wr_req_valid),
    .wr_req_ready(wr_req_ready),
    .wr_data_valid(wr_data_valid),
    .wr_data_ready(wr_data_ready),
    .wr_data(wr_data),
    .wr_done_valid(wr_done_valid),
    .planned_valid(planned_valid),
    .planned_ready(planned_ready),
    .planned(planned),
    .load_claim_valid(load_claim_valid),
    .load_claim_ready(load_claim_ready),
    .loaded_valid_i(loaded_valid),
    .loaded_ready_o(loaded_ready),
    .loaded(loaded),
    .computed_valid(computed_valid),
    .computed_ready(computed_ready),
    .computed(computed),
    .drain_release_valid(drain_release_valid)
);
