module ppl_regs
  import ppl_pkg::*;
#(
    parameter ppl_cfg_t Cfg = DefaultCfg,
    parameter type lite_req_t = ppl_pkg::lite_req_t,
    parameter type lite_rsp_t = ppl_pkg::lite_rsp_t
) (
    input logic clk_i,
    // the assertions sample the reset synchronously in disable iff, which is simulation only
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */
    input lite_req_t lite_req_i,
    output lite_rsp_t lite_rsp_o,
    output ppl_regs_cfg_t cfg_o,
    input ppl_regs_status_t status_i,
    output logic irq_o
);

  localparam int unsigned StrobeBytes = LiteDataWidth / 8;
  localparam int unsigned ByteOffsetWidth = $clog2(StrobeBytes);
  localparam int unsigned WordAddrWidth = LiteAddrWidth - ByteOffsetWidth;
  localparam int unsigned DringBaseLsb = 5;
  localparam int unsigned CringBaseLsb = 4;
  localparam int unsigned BaseHiWidth = AddrWidth - LiteDataWidth;
  localparam logic [RingLog2Width-1:0] ResetLog2 = RingLog2Width'(4);
  localparam logic [RingLog2Width-1:0] MinLog2 = RingLog2Width'(1);
  localparam logic [RingLog2Width-1:0] MaxLog2 = RingLog2Width'(12);
  localparam int unsigned ErrStatusPadWidth = LiteDataWidth - RingIndexWidth - 1;

  typedef logic [LiteDataWidth-1:0] word_t;
  typedef logic [WordAddrWidth-1:0] word_addr_t;

  // write channel holding registers
  logic                                  aw_full_q;
  word_addr_t                            aw_addr_q;
  logic                                  w_full_q;
  word_t                                 w_data_q;
  logic       [         StrobeBytes-1:0] w_strb_q;
  logic                                  b_valid_q;
  logic       [                     1:0] b_resp_q;
  logic                                  write_commit;
  word_t                                 write_mask;

  // read channel
  logic                                  r_valid_q;
  word_t                                 r_data_q;
  logic       [                     1:0] r_resp_q;
  logic                                  read_accept;
  word_t                                 read_data;
  logic                                  read_hit;

  // register state
  logic                                  enable_q;
  logic                                  irq_cpl_en_q;
  logic                                  irq_err_en_q;
  logic       [AddrWidth-1:DringBaseLsb] dring_base_q;
  logic       [       RingLog2Width-1:0] dring_log2_q;
  logic       [      RingIndexWidth-1:0] dring_prod_q;
  logic                                  dring_clear_q;
  logic       [AddrWidth-1:CringBaseLsb] cring_base_q;
  logic       [       RingLog2Width-1:0] cring_log2_q;
  logic       [      RingIndexWidth-1:0] cring_cons_q;
  logic                                  cring_clear_q;
  logic                                  irq_cpl_q;
  logic                                  irq_err_q;
  logic                                  cpl_write_err_q;
  logic       [      RingIndexWidth-1:0] first_index_q;
  logic       [      RingIndexWidth-1:0] err_count_q;

  // decoded write
  logic                                  ring_writable;
  word_t                                 write_old;
  word_t                                 write_value;
  logic                                  write_hit;
  logic       [       RingLog2Width-1:0] size_value;
  logic                                  size_valid;
  logic                                  clear_irq_cpl;
  logic                                  clear_irq_err;
  logic                                  clear_cpl_write_err;

  // current register words
  word_t                                 ctrl_word;
  word_t                                 status_word;
  word_t                                 dring_base_lo_word;
  word_t                                 dring_base_hi_word;
  word_t                                 dring_size_word;
  word_t                                 cring_base_lo_word;
  word_t                                 cring_base_hi_word;
  word_t                                 cring_size_word;
  word_t                                 irq_status_word;
  word_t                                 err_status_word;

  assign ctrl_word = word_t'({irq_err_en_q, irq_cpl_en_q, enable_q});
  assign status_word = word_t'({status_i.idle, status_i.busy});
  assign dring_base_lo_word = {dring_base_q[LiteDataWidth-1:DringBaseLsb], DringBaseLsb'(0)};
  assign dring_base_hi_word = word_t'(dring_base_q[AddrWidth-1:LiteDataWidth]);
  assign dring_size_word = word_t'(dring_log2_q);
  assign cring_base_lo_word = {cring_base_q[LiteDataWidth-1:CringBaseLsb], CringBaseLsb'(0)};
  assign cring_base_hi_word = word_t'(cring_base_q[AddrWidth-1:LiteDataWidth]);
  assign cring_size_word = word_t'(cring_log2_q);
  assign irq_status_word = word_t'({irq_err_q, irq_cpl_q});
  assign err_status_word = {first_index_q, ErrStatusPadWidth'(0), cpl_write_err_q};

  // channel handshakes
  assign lite_rsp_o.aw_ready = rst_ni && !aw_full_q;
  assign lite_rsp_o.w_ready = rst_ni && !w_full_q;
  assign lite_rsp_o.b_valid = b_valid_q;
  assign lite_rsp_o.b_resp = b_resp_q;
  assign lite_rsp_o.ar_ready = rst_ni && !r_valid_q;
  assign lite_rsp_o.r_valid = r_valid_q;
  assign lite_rsp_o.r.data = r_data_q;
  assign lite_rsp_o.r.resp = r_resp_q;

  assign write_commit = aw_full_q && w_full_q && !b_valid_q;
  assign read_accept = lite_req_i.ar_valid && lite_rsp_o.ar_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RespOkay;
      r_valid_q <= 1'b0;
      r_resp_q  <= RespOkay;
    end else begin
      if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
        aw_full_q <= 1'b1;
      end else if (write_commit) begin
        aw_full_q <= 1'b0;
      end

      if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
        w_full_q <= 1'b1;
      end else if (write_commit) begin
        w_full_q <= 1'b0;
      end

      if (write_commit) begin
        b_valid_q <= 1'b1;
        b_resp_q  <= write_hit ? RespOkay : RespSlvErr;
      end else if (lite_req_i.b_ready) begin
        b_valid_q <= 1'b0;
      end

      if (read_accept) begin
        r_valid_q <= 1'b1;
        r_resp_q  <= read_hit ? RespOkay : RespSlvErr;
      end else if (lite_req_i.r_ready) begin
        r_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_addr_q <= '0;
      w_strb_q  <= '0;
    end else begin
      if (lite_req_i.aw_valid && lite_rsp_o.aw_ready) begin
        aw_addr_q <= lite_req_i.aw.addr[LiteAddrWidth-1:ByteOffsetWidth];
      end
      if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
        w_strb_q <= lite_req_i.w.strb;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (lite_req_i.w_valid && lite_rsp_o.w_ready) begin
      w_data_q <= lite_req_i.w.data;
    end
    if (read_accept) begin
      r_data_q <= read_data;
    end
  end

  // register words by offset
  function automatic void lookup(input word_addr_t addr, output word_t data, output logic hit);
    hit  = 1'b1;
    data = '0;
    unique case ({
      addr, ByteOffsetWidth'(0)
    })
      RegId:          data = IdValue;
      RegVersion:     data = VersionValue;
      RegCtrl:        data = ctrl_word;
      RegStatus:      data = status_word;
      RegDringBaseLo: data = dring_base_lo_word;
      RegDringBaseHi: data = dring_base_hi_word;
      RegDringSize:   data = dring_size_word;
      RegDringProd:   data = word_t'(dring_prod_q);
      RegDringCons:   data = word_t'(status_i.dring_cons);
      RegCringBaseLo: data = cring_base_lo_word;
      RegCringBaseHi: data = cring_base_hi_word;
      RegCringSize:   data = cring_size_word;
      RegCringProd:   data = word_t'(status_i.cring_prod);
      RegCringCons:   data = word_t'(cring_cons_q);
      RegIrqStatus:   data = irq_status_word;
      RegErrStatus:   data = err_status_word;
      RegErrCount:    data = word_t'(err_count_q);
      default:        hit = 1'b0;
    endcase
  endfunction

  always_comb begin
    lookup(lite_req_i.ar.addr[LiteAddrWidth-1:ByteOffsetWidth], read_data, read_hit);
    lookup(aw_addr_q, write_old, write_hit);
  end

  // byte strobes
  always_comb begin
    for (int b = 0; b < StrobeBytes; b++) begin
      write_mask[8*b+:8] = {8{w_strb_q[b]}};
    end
  end

  assign write_value = (write_old & ~write_mask) | (w_data_q & write_mask);

  // ring geometry is frozen while the engine runs or has traffic out
  assign ring_writable = !enable_q && status_i.idle;
  assign size_value = w_data_q[RingLog2Width-1:0];
  assign size_valid = w_strb_q[0] && (size_value >= MinLog2) && (size_value <= MaxLog2);

  assign clear_irq_cpl = write_commit && ({aw_addr_q, ByteOffsetWidth'(0)} == RegIrqStatus) &&
      w_strb_q[0] && w_data_q[0];
  assign clear_irq_err = write_commit && ({aw_addr_q, ByteOffsetWidth'(0)} == RegIrqStatus) &&
      w_strb_q[0] && w_data_q[1];
  assign clear_cpl_write_err = write_commit && ({aw_addr_q, ByteOffsetWidth'(0)} == RegErrStatus) &&
      w_strb_q[0] && w_data_q[0];

  // software registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      irq_cpl_en_q  <= 1'b0;
      irq_err_en_q  <= 1'b0;
      dring_base_q  <= '0;
      dring_log2_q  <= ResetLog2;
      dring_prod_q  <= '0;
      dring_clear_q <= 1'b0;
      cring_base_q  <= '0;
      cring_log2_q  <= ResetLog2;
      cring_cons_q  <= '0;
      cring_clear_q <= 1'b0;
    end else begin
      dring_clear_q <= 1'b0;
      cring_clear_q <= 1'b0;

      if (write_commit) begin
        unique case ({
          aw_addr_q, ByteOffsetWidth'(0)
        })
          RegCtrl: begin
            enable_q     <= write_value[0];
            irq_cpl_en_q <= write_value[1];
            irq_err_en_q <= write_value[2];
          end
          RegDringBaseLo: begin
            if (ring_writable) begin
              dring_base_q[LiteDataWidth-1:DringBaseLsb] <= write_value[LiteDataWidth-1:DringBaseLsb];
            end
          end
          RegDringBaseHi: begin
            if (ring_writable) begin
              dring_base_q[AddrWidth-1:LiteDataWidth] <= write_value[BaseHiWidth-1:0];
            end
          end
          RegDringSize: begin
            if (ring_writable && size_valid) begin
              dring_log2_q  <= size_value;
              dring_prod_q  <= '0;
              dring_clear_q <= 1'b1;
            end
          end
          RegDringProd: begin
            dring_prod_q <= write_value[RingIndexWidth-1:0];
          end
          RegCringBaseLo: begin
            if (ring_writable) begin
              cring_base_q[LiteDataWidth-1:CringBaseLsb] <= write_value[LiteDataWidth-1:CringBaseLsb];
            end
          end
          RegCringBaseHi: begin
            if (ring_writable) begin
              cring_base_q[AddrWidth-1:LiteDataWidth] <= write_value[BaseHiWidth-1:0];
            end
          end
          RegCringSize: begin
            if (ring_writable && size_valid) begin
              cring_log2_q  <= size_value;
              cring_cons_q  <= '0;
              cring_clear_q <= 1'b1;
            end
          end
          RegCringCons: begin
            cring_cons_q <= write_value[RingIndexWidth-1:0];
          end
          default: ;
        endcase
      end
    end
  end

  // status bits set by hardware, which wins over a clearing write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_cpl_q       <= 1'b0;
      irq_err_q       <= 1'b0;
      cpl_write_err_q <= 1'b0;
      first_index_q   <= '0;
      err_count_q     <= '0;
    end else begin
      if (status_i.cpl_done) begin
        irq_cpl_q <= 1'b1;
      end else if (clear_irq_cpl) begin
        irq_cpl_q <= 1'b0;
      end

      if (status_i.cpl_error) begin
        irq_err_q       <= 1'b1;
        cpl_write_err_q <= 1'b1;
        err_count_q     <= err_count_q + 1'b1;
      end else begin
        if (clear_irq_err) begin
          irq_err_q <= 1'b0;
        end
        if (clear_cpl_write_err) begin
          cpl_write_err_q <= 1'b0;
        end
      end

      if (status_i.cpl_error && (!cpl_write_err_q || clear_cpl_write_err)) begin
        first_index_q <= status_i.cpl_error_index;
      end
    end
  end

  assign irq_o = (irq_cpl_q && irq_cpl_en_q) || (irq_err_q && irq_err_en_q);

  // configuration out
  always_comb begin
    cfg_o             = '0;
    cfg_o.enable      = enable_q;
    cfg_o.dring_base  = {dring_base_q, DringBaseLsb'(0)};
    cfg_o.dring_log2  = dring_log2_q;
    cfg_o.dring_prod  = dring_prod_q;
    cfg_o.dring_clear = dring_clear_q;
    cfg_o.cring_base  = {cring_base_q, CringBaseLsb'(0)};
    cfg_o.cring_log2  = cring_log2_q;
    cfg_o.cring_cons  = cring_cons_q;
    cfg_o.cring_clear = cring_clear_q;
  end

  if (Cfg.lite_addr_width != LiteAddrWidth || Cfg.addr_width != AddrWidth) begin : g_bad_cfg
    $error("ppl_regs is built for the package register and bus address widths");
  end

`ifndef SYNTHESIS
  a_b_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      b_valid_q && !lite_req_i.b_ready |=> b_valid_q && $stable(
      b_resp_q
  ));

  a_r_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_q && !lite_req_i.r_ready |=> r_valid_q && $stable(
      r_data_q
  ) && $stable(
      r_resp_q
  ));

  a_aw_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lite_req_i.aw_valid && !lite_rsp_o.aw_ready |=> lite_req_i.aw_valid &&
      $stable(
      lite_req_i.aw
  ));

  a_w_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lite_req_i.w_valid && !lite_rsp_o.w_ready |=> lite_req_i.w_valid && $stable(
      lite_req_i.w
  ));

  a_ar_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lite_req_i.ar_valid && !lite_rsp_o.ar_ready |=> lite_req_i.ar_valid &&
      $stable(
      lite_req_i.ar
  ));

  a_one_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni) b_valid_q |-> !write_commit);

  a_clear_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dring_clear_q || cring_clear_q |=> !dring_clear_q && !cring_clear_q);

  a_log2_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      dring_log2_q >= MinLog2 && dring_log2_q <= MaxLog2 &&
      cring_log2_q >= MinLog2 && cring_log2_q <= MaxLog2);

  a_geometry_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni) enable_q |=> $stable(
      dring_base_q
  ) && $stable(
      cring_base_q
  ) && $stable(
      dring_log2_q
  ) && $stable(
      cring_log2_q
  ));

  a_reset_quiet :
  assert property (@(posedge clk_i) !rst_ni |-> !lite_rsp_o.aw_ready && !lite_rsp_o.w_ready &&
      !lite_rsp_o.ar_ready && !lite_rsp_o.b_valid && !lite_rsp_o.r_valid && !irq_o);
`endif

endmodule
