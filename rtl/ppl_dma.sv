module ppl_dma
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type axi_req_t = ppl_pkg::axi_req_t,
    parameter type axi_rsp_t = ppl_pkg::axi_rsp_t,
    parameter int unsigned NumReaders = 2,
    parameter int unsigned NumWriters = 2
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    output axi_req_t axi_req_o,
    input  axi_rsp_t axi_rsp_i,

    // read clients
    input  logic           [NumReaders-1:0] rd_req_valid_i,
    output logic           [NumReaders-1:0] rd_req_ready_o,
    input  ppl_dma_req_t   [NumReaders-1:0] rd_req_i,
    output logic           [NumReaders-1:0] rd_data_valid_o,
    input  logic           [NumReaders-1:0] rd_data_ready_i,
    output ppl_dma_rdata_t                  rd_data_o,

    // write clients
    input  logic           [NumWriters-1:0] wr_req_valid_i,
    output logic           [NumWriters-1:0] wr_req_ready_o,
    input  ppl_dma_req_t   [NumWriters-1:0] wr_req_i,
    input  logic           [NumWriters-1:0] wr_data_valid_i,
    output logic           [NumWriters-1:0] wr_data_ready_o,
    input  ppl_dma_wdata_t [NumWriters-1:0] wr_data_i,
    output logic           [NumWriters-1:0] wr_done_valid_o,
    output ppl_dma_done_t                   wr_done_o,

    output logic idle_o
);

  axi_ax_t ar;
  axi_ax_t aw;
  axi_w_t  w;
  logic    ar_valid;
  logic    r_ready;
  logic    aw_valid;
  logic    w_valid;
  logic    b_ready;
  logic    read_idle;
  logic    write_idle;

  ppl_dma_read #(
      .Cfg       (Cfg),
      .NumReaders(NumReaders)
  ) u_read (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .ar_valid_o  (ar_valid),
      .ar_ready_i  (axi_rsp_i.ar_ready),
      .ar_o        (ar),
      .r_valid_i   (axi_rsp_i.r_valid),
      .r_ready_o   (r_ready),
      .r_i         (axi_rsp_i.r),
      .req_valid_i (rd_req_valid_i),
      .req_ready_o (rd_req_ready_o),
      .req_i       (rd_req_i),
      .data_valid_o(rd_data_valid_o),
      .data_ready_i(rd_data_ready_i),
      .data_o      (rd_data_o),
      .idle_o      (read_idle)
  );

  ppl_dma_write #(
      .Cfg       (Cfg),
      .NumWriters(NumWriters)
  ) u_write (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .aw_valid_o  (aw_valid),
      .aw_ready_i  (axi_rsp_i.aw_ready),
      .aw_o        (aw),
      .w_valid_o   (w_valid),
      .w_ready_i   (axi_rsp_i.w_ready),
      .w_o         (w),
      .b_valid_i   (axi_rsp_i.b_valid),
      .b_ready_o   (b_ready),
      .b_i         (axi_rsp_i.b),
      .req_valid_i (wr_req_valid_i),
      .req_ready_o (wr_req_ready_o),
      .req_i       (wr_req_i),
      .data_valid_i(wr_data_valid_i),
      .data_ready_o(wr_data_ready_o),
      .data_i      (wr_data_i),
      .done_valid_o(wr_done_valid_o),
      .done_o      (wr_done_o),
      .idle_o      (write_idle)
  );

  always_comb begin
    axi_req_o          = '0;
    axi_req_o.ar       = ar;
    axi_req_o.ar_valid = ar_valid;
    axi_req_o.r_ready  = r_ready;
    axi_req_o.aw       = aw;
    axi_req_o.aw_valid = aw_valid;
    axi_req_o.w        = w;
    axi_req_o.w_valid  = w_valid;
    axi_req_o.b_ready  = b_ready;
  end

  assign idle_o = read_idle && write_idle;

endmodule
