logic clk = 1'b0;

always #5 clk = ~clk;

axi_req_t                        axi_req;
axi_rsp_t                        axi_rsp;
logic           [NumReaders-1:0] rd_req_valid;
logic           [NumReaders-1:0] rd_req_ready;
ppl_dma_req_t   [NumReaders-1:0] rd_req;
logic           [NumReaders-1:0] rd_data_valid;
logic           [NumReaders-1:0] rd_data_ready;
ppl_dma_rdata_t                  rd_data;
logic           [NumWriters-1:0] wr_req_valid;
logic           [NumWriters-1:0] wr_req_ready;
ppl_dma_req_t   [NumWriters-1:0] wr_req;
logic           [NumWriters-1:0] wr_data_valid;
logic           [NumWriters-1:0] wr_data_ready;
ppl_dma_wdata_t [NumWriters-1:0] wr_data;
logic           [NumWriters-1:0] wr_done_valid;
ppl_dma_done_t                   wr_done;
logic                            idle;

ppl_dma #(
    .NumReaders(NumReaders),
    .NumWriters(NumWriters)
) u_dut (
    .clk_i          (clk),
    .rst_ni         (rst_n),
    .axi_req_o      (axi_req),
    .axi_rsp_i      (axi_rsp),
    .rd_req_valid_i (rd_req_valid),
    .rd_req_ready_o (rd_req_ready),
    .rd_req_i       (rd_req),
    .rd_data_valid_o(rd_data_valid),
    .rd_data_ready_i(rd_data_ready),
    .rd_data_o      (rd_data),
    .wr_req_valid_i (wr_req_valid),
    .wr_req_ready_o (wr_req_ready),
    .wr_req_i       (wr_req),
    .wr_data_valid_i(wr_data_valid),
    .wr_data_ready_o(wr_data_ready),
    .wr_data_i      (wr_data),
    .wr_done_valid_o(wr_done_valid),
    .wr_done_o      (wr_done),
    .idle_o         (idle)
);
