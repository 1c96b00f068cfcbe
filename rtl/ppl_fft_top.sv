module ppl_fft_top
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type lite_req_t = ppl_pkg::lite_req_t,
    parameter type lite_rsp_t = ppl_pkg::lite_rsp_t,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i,
    output logic      irq_o
);

  localparam int unsigned ReadDescriptor = 0;
  localparam int unsigned ReadLoad = 1;
  localparam int unsigned WriteDrain = 0;
  localparam int unsigned WriteRecord = 1;
  localparam int unsigned NumReaders = 2;
  localparam int unsigned NumWriters = 2;

  // registers
  ppl_regs_cfg_t                         regs_cfg;
  ppl_regs_status_t                      regs_status;

  // dma clients
  logic             [    NumReaders-1:0] rd_req_valid;
  logic             [    NumReaders-1:0] rd_req_ready;
  ppl_dma_req_t     [    NumReaders-1:0] rd_req;
  logic             [    NumReaders-1:0] rd_data_valid;
  logic             [    NumReaders-1:0] rd_data_ready;
  ppl_dma_rdata_t                        rd_data;
  logic             [    NumWriters-1:0] wr_req_valid;
  logic             [    NumWriters-1:0] wr_req_ready;
  ppl_dma_req_t     [    NumWriters-1:0] wr_req;
  logic             [    NumWriters-1:0] wr_data_valid;
  logic             [    NumWriters-1:0] wr_data_ready;
  ppl_dma_wdata_t   [    NumWriters-1:0] wr_data;
  logic             [    NumWriters-1:0] wr_done_valid;
  ppl_dma_done_t                         wr_done;
  logic                                  dma_idle;

  // job pipeline
  logic                                  job_valid;
  logic                                  job_ready;
  ppl_job_t                              job;
  logic                                  planned_valid;
  logic                                  planned_ready;
  ppl_planned_t                          planned;
  logic                                  loaded_valid;
  logic                                  loaded_ready;
  ppl_loaded_t                           loaded;
  logic                                  token_valid;
  logic                                  token_ready;
  ppl_result_t                           token;
  logic                                  computed_valid;
  logic                                  computed_ready;
  ppl_computed_t                         computed;
  logic                                  result_valid;
  logic                                  result_ready;
  ppl_result_t                           result;

  // buffers
  logic                                  load_claim_valid;
  logic                                  load_claim_ready;
  logic             [   BufferWidth-1:0] load_claim_buffer;
  logic                                  dst_claim_valid;
  logic                                  dst_claim_ready;
  logic             [   BufferWidth-1:0] dst_claim_buffer;
  logic                                  head_has_dst;
  logic                                  load_release_valid;
  logic             [   BufferWidth-1:0] load_release_buffer;
  logic                                  drain_release_valid;
  logic             [   BufferWidth-1:0] drain_release_buffer;
  // read only by the assertions below
  /* verilator lint_off UNUSEDSIGNAL */
  logic             [    NumBuffers-1:0] buffer_free;
  /* verilator lint_on UNUSEDSIGNAL */
  ppl_port_t                             load_write;
  ppl_port_t                             compute_read;
  ppl_rdata_t                            compute_rdata;
  ppl_port_t                             compute_write;
  ppl_port_t                             drain_read;
  ppl_rdata_t                            drain_rdata;

  // status
  logic                                  queue_busy;
  logic                                  load_busy;
  logic                                  compute_busy;
  logic                                  drain_busy;
  logic                                  completion_busy;
  logic             [RingIndexWidth-1:0] dring_cons;
  logic             [RingIndexWidth-1:0] cring_prod;
  logic                                  cpl_done;
  logic                                  cpl_error;
  logic             [RingIndexWidth-1:0] cpl_error_index;
  logic             [      SeqWidth-1:0] owed_seq;
  logic                                  busy;

  assign busy = queue_busy | planned_valid | load_busy | compute_busy | drain_busy | completion_busy;

  always_comb begin
    regs_status = '0;
    regs_status.busy = busy;
    regs_status.idle = ~busy & dma_idle;
    regs_status.dring_cons = dring_cons;
    regs_status.cring_prod = cring_prod;
    regs_status.cpl_done = cpl_done;
    regs_status.cpl_error = cpl_error;
    regs_status.cpl_error_index = cpl_error_index;
  end

  ppl_regs #(
      .Cfg(Cfg),
      .lite_req_t(lite_req_t),
      .lite_rsp_t(lite_rsp_t)
  ) u_regs (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .lite_req_i(lite_req_i),
      .lite_rsp_o(lite_rsp_o),
      .cfg_o(regs_cfg),
      .status_i(regs_status),
      .irq_o(irq_o)
  );

  ppl_job_queue #(
      .Cfg(Cfg)
  ) u_job_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(regs_cfg),
      .dring_cons_o(dring_cons),
      .busy_o(queue_busy),
      .rd_req_valid_o(rd_req_valid[ReadDescriptor]),
      .rd_req_ready_i(rd_req_ready[ReadDescriptor]),
      .rd_req_o(rd_req[ReadDescriptor]),
      .rd_data_valid_i(rd_data_valid[ReadDescriptor]),
      .rd_data_ready_o(rd_data_ready[ReadDescriptor]),
      .rd_data_i(rd_data),
      .job_valid_o(job_valid),
      .job_ready_i(job_ready),
      .job_o(job)
  );

  ppl_plan #(
      .Cfg(Cfg)
  ) u_plan (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .job_valid_i(job_valid),
      .job_ready_o(job_ready),
      .job_i(job),
      .planned_valid_o(planned_valid),
      .planned_ready_i(planned_ready),
      .planned_o(planned)
  );

  ppl_load #(
      .Cfg(Cfg)
  ) u_load (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .planned_valid_i(planned_valid),
      .planned_ready_o(planned_ready),
      .planned_i(planned),
      .owed_seq_i(owed_seq),
      .rd_req_valid_o(rd_req_valid[ReadLoad]),
      .rd_req_ready_i(rd_req_ready[ReadLoad]),
      .rd_req_o(rd_req[ReadLoad]),
      .rd_data_valid_i(rd_data_valid[ReadLoad]),
      .rd_data_ready_o(rd_data_ready[ReadLoad]),
      .rd_data_i(rd_data),
      .claim_valid_o(load_claim_valid),
      .claim_ready_i(load_claim_ready),
      .claim_buffer_i(load_claim_buffer),
      .release_valid_o(load_release_valid),
      .release_buffer_o(load_release_buffer),
      .write_o(load_write),
      .loaded_valid_o(loaded_valid),
      .loaded_ready_i(loaded_ready),
      .loaded_o(loaded),
      .token_valid_o(token_valid),
      .token_ready_i(token_ready),
      .token_o(token),
      .busy_o(load_busy)
  );

  ppl_compute #(
      .Cfg(Cfg)
  ) u_compute (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .loaded_valid_i(loaded_valid),
      .loaded_ready_o(loaded_ready),
      .loaded_i(loaded),
      .dst_claim_valid_o(dst_claim_valid),
      .dst_claim_ready_i(dst_claim_ready),
      .dst_claim_buffer_i(dst_claim_buffer),
      .head_has_dst_o(head_has_dst),
      .read_o(compute_read),
      .rdata_i(compute_rdata),
      .write_o(compute_write),
      .computed_valid_o(computed_valid),
      .computed_ready_i(computed_ready),
      .computed_o(computed),
      .busy_o(compute_busy)
  );

  ppl_drain #(
      .Cfg(Cfg)
  ) u_drain (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .computed_valid_i(computed_valid),
      .computed_ready_o(computed_ready),
      .computed_i(computed),
      .read_o(drain_read),
      .rdata_i(drain_rdata),
      .release_valid_o(drain_release_valid),
      .release_buffer_o(drain_release_buffer),
      .wr_req_valid_o(wr_req_valid[WriteDrain]),
      .wr_req_ready_i(wr_req_ready[WriteDrain]),
      .wr_req_o(wr_req[WriteDrain]),
      .wr_data_valid_o(wr_data_valid[WriteDrain]),
      .wr_data_ready_i(wr_data_ready[WriteDrain]),
      .wr_data_o(wr_data[WriteDrain]),
      .result_valid_o(result_valid),
      .result_ready_i(result_ready),
      .result_o(result),
      .busy_o(drain_busy)
  );

  ppl_completion #(
      .Cfg(Cfg)
  ) u_completion (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .cfg_i(regs_cfg),
      .result_valid_i(result_valid),
      .result_ready_o(result_ready),
      .result_i(result),
      .token_valid_i(token_valid),
      .token_ready_o(token_ready),
      .token_i(token),
      .drain_done_valid_i(wr_done_valid[WriteDrain]),
      .drain_done_i(wr_done),
      .wr_req_valid_o(wr_req_valid[WriteRecord]),
      .wr_req_ready_i(wr_req_ready[WriteRecord]),
      .wr_req_o(wr_req[WriteRecord]),
      .wr_data_valid_o(wr_data_valid[WriteRecord]),
      .wr_data_ready_i(wr_data_ready[WriteRecord]),
      .wr_data_o(wr_data[WriteRecord]),
      .done_valid_i(wr_done_valid[WriteRecord]),
      .done_i(wr_done),
      .cring_prod_o(cring_prod),
      .cpl_done_o(cpl_done),
      .cpl_error_o(cpl_error),
      .cpl_error_index_o(cpl_error_index),
      .busy_o(completion_busy),
      .owed_seq_o(owed_seq)
  );

  ppl_buffer_pool #(
      .Cfg(Cfg)
  ) u_buffer_pool (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .load_claim_valid_i(load_claim_valid),
      .load_claim_ready_o(load_claim_ready),
      .load_claim_buffer_o(load_claim_buffer),
      .dst_claim_valid_i(dst_claim_valid),
      .dst_claim_ready_o(dst_claim_ready),
      .dst_claim_buffer_o(dst_claim_buffer),
      .head_has_dst_i(head_has_dst),
      .load_release_valid_i(load_release_valid),
      .load_release_buffer_i(load_release_buffer),
      .drain_release_valid_i(drain_release_valid),
      .drain_release_buffer_i(drain_release_buffer),
      .free_o(buffer_free),
      .load_write_i(load_write),
      .compute_read_i(compute_read),
      .compute_rdata_o(compute_rdata),
      .compute_write_i(compute_write),
      .drain_read_i(drain_read),
      .drain_rdata_o(drain_rdata)
  );

  ppl_dma #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .NumReaders(NumReaders),
      .NumWriters(NumWriters)
  ) u_dma (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .axi_req_o(axi_req_o),
      .axi_rsp_i(axi_rsp_i),
      .rd_req_valid_i(rd_req_valid),
      .rd_req_ready_o(rd_req_ready),
      .rd_req_i(rd_req),
      .rd_data_valid_o(rd_data_valid),
      .rd_data_ready_i(rd_data_ready),
      .rd_data_o(rd_data),
      .wr_req_valid_i(wr_req_valid),
      .wr_req_ready_o(wr_req_ready),
      .wr_req_i(wr_req),
      .wr_data_valid_i(wr_data_valid),
      .wr_data_ready_o(wr_data_ready),
      .wr_data_i(wr_data),
      .wr_done_valid_o(wr_done_valid),
      .wr_done_o(wr_done),
      .idle_o(dma_idle)
  );

`ifndef SYNTHESIS
  logic compute_read_any;
  logic compute_write_any;

  always_comb begin
    compute_read_any  = 1'b0;
    compute_write_any = 1'b0;
    for (int lane = 0; lane < NumLanes; lane++) begin
      compute_read_any |= compute_read.lanes[lane].valid;
      compute_write_any |= compute_write.lanes[lane].valid;
    end
  end

  // a buffer has one owner, so the two compute ports never meet on one
  a_compute_ports_disjoint :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    compute_read_any && compute_write_any |-> compute_read.buffer != compute_write.buffer);

  // the compute stage keeps one destination from reset on, every other buffer is free when idle
  a_idle_buffers_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) regs_status.idle |-> $countones(
      buffer_free
  ) >= NumBuffers - 1);

  a_idle_quiet :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    regs_status.idle |-> !axi_req_o.ar_valid && !axi_req_o.aw_valid && !axi_req_o.w_valid);
`endif

endmodule
