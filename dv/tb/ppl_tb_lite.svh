class ppl_tb_lite_txn;
  bit write;
  logic [LiteAddrWidth-1:0] addr;
  logic [31:0] data;
  logic [3:0] strb = 4'hF;
  logic [1:0] resp;
  logic [31:0] rdata;
  bit eager;
  // delays below are kept as set instead of drawn
  bit preset;
  // AW and W may go out while the write before still waits for its B
  bit early;
  bit done;
  bit aborted;
  longint unsigned start;
  longint unsigned accept_cycle;
  longint unsigned done_cycle;
  int unsigned aw_delay;
  int unsigned w_delay;
  int unsigned ready_delay;
  bit aw_sent;
  bit w_sent;
  bit ar_sent;
endclass

class ppl_tb_lite;
  virtual ppl_tb_if vif;
  ppl_tb_rand rng;
  mailbox #(ppl_tb_lite_txn) write_box = new();
  mailbox #(ppl_tb_lite_txn) read_box = new();
  ppl_tb_lite_txn write_txn;
  ppl_tb_lite_txn early_write;
  ppl_tb_lite_txn read_txn;
  int unsigned max_delay = 3;
  bit trace;
  lite_req_t drive;

  // last sample
  bit sampled_live;
  bit after_reset;
  lite_rsp_t rsp;
  lite_rsp_t previous_rsp;
  lite_req_t req;
  bit aw_fire;
  bit w_fire;
  bit b_fire;
  bit ar_fire;
  bit r_fire;

  // statistics
  int unsigned order_count[3];
  int unsigned first_cycle_accesses;

  function new(virtual ppl_tb_if vif, ppl_tb_rand rng);
    this.vif = vif;
    this.rng = rng;
    drive = '0;
    trace = $test$plusargs("TRACE");
  endfunction

  task write(logic [LiteAddrWidth-1:0] addr, logic [31:0] data, output logic [1:0] resp,
             input logic [3:0] strb = 4'hF);
    ppl_tb_lite_txn txn = new();
    txn.write = 1;
    txn.addr  = addr;
    txn.data  = data;
    txn.strb  = strb;
    submit(txn);
    resp = txn.resp;
  endtask

  task read(logic [LiteAddrWidth-1:0] addr, output logic [31:0] data, output logic [1:0] resp);
    ppl_tb_lite_txn txn = new();
    txn.write = 0;
    txn.addr  = addr;
    submit(txn);
    data = txn.rdata;
    resp = txn.resp;
  endtask

  // write and read that must return OKAY
  task write_ok(logic [LiteAddrWidth-1:0] addr, logic [31:0] data);
    logic [1:0] resp;
    write(addr, data, resp);
    if (resp != RespOkay)
      ppl_tb_log::error($sformatf("lite: write of 0x%03h returned %0d", addr, resp));
  endtask

  task read_ok(logic [LiteAddrWidth-1:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    read(addr, data, resp);
    if (resp != RespOkay)
      ppl_tb_log::error($sformatf("lite: read of 0x%03h returned %0d", addr, resp));
  endtask

  task submit(ppl_tb_lite_txn txn);
    post(txn);
    while (!txn.done) @(posedge vif.clk);
  endtask

  function void post(ppl_tb_lite_txn txn);
    if (txn.write) void'(write_box.try_put(txn));
    else void'(read_box.try_put(txn));
  endfunction

  function void abort();
    if (write_txn != null) begin
      write_txn.aborted = 1;
      write_txn.done = 1;
    end
    if (early_write != null) begin
      early_write.aborted = 1;
      early_write.done = 1;
    end
    if (read_txn != null) begin
      read_txn.aborted = 1;
      read_txn.done = 1;
    end
    write_txn = null;
    early_write = null;
    read_txn = null;
    drive = '0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      #(DriveSkew);
      if (!vif.rst_n) begin
        abort();
      end else begin
        if (sampled_live) commit(vif.cycle);
        drive_next(vif.cycle);
      end
      vif.lite_req_drive = drive;
      @(negedge vif.clk);
      sample ();
    end
  endtask

  function void sample ();
    previous_rsp = rsp;
    rsp = vif.lite_rsp;
    req = vif.lite_req;
    if (!vif.rst_n) begin
      if (rsp.aw_ready || rsp.w_ready || rsp.b_valid || rsp.ar_ready || rsp.r_valid)
        ppl_tb_log::error("lite: slave valid or ready high during reset");
      if (vif.irq) ppl_tb_log::error("irq_o high during reset");
      sampled_live = 0;
      after_reset = 1;
      rsp = '0;
      return;
    end
    if (after_reset && !(rsp.aw_ready && rsp.w_ready && rsp.ar_ready))
      ppl_tb_log::error(
          "lite: AWREADY, WREADY and ARREADY not all high in the first cycle after reset");
    if (after_reset && (req.aw_valid || req.ar_valid)) first_cycle_accesses++;
    after_reset = 0;

    if (sampled_live) begin
      if (previous_rsp.b_valid && !b_fire && (!rsp.b_valid || rsp.b_resp != previous_rsp.b_resp))
        ppl_tb_log::error("lite: B dropped or changed before BREADY");
      if (previous_rsp.r_valid && !r_fire && (!rsp.r_valid || rsp.r != previous_rsp.r))
        ppl_tb_log::error("lite: R dropped or changed before RREADY");
    end
    aw_fire = req.aw_valid && rsp.aw_ready;
    w_fire  = req.w_valid && rsp.w_ready;
    b_fire  = rsp.b_valid && req.b_ready;
    ar_fire = req.ar_valid && rsp.ar_ready;
    r_fire  = rsp.r_valid && req.r_ready;
    if (rsp.b_valid && (write_txn == null || !write_txn.aw_sent || !write_txn.w_sent))
      ppl_tb_log::error("lite: B without a write");
    if (rsp.r_valid && (read_txn == null || !read_txn.ar_sent))
      ppl_tb_log::error("lite: R without a read");
    sampled_live = 1;
  endfunction

  function void commit(longint unsigned cycle);
    if (write_txn != null) begin
      bit both_before = write_txn.aw_sent && write_txn.w_sent;
      bit early_before = early_write != null && early_write.aw_sent && early_write.w_sent;

      // AW and W go to the early write once the oldest has sent its own
      if (aw_fire && !write_txn.aw_sent) write_txn.aw_sent = 1;
      else if (aw_fire && early_write != null) early_write.aw_sent = 1;
      if (w_fire && !write_txn.w_sent) write_txn.w_sent = 1;
      else if (w_fire && early_write != null) early_write.w_sent = 1;
      if (!both_before && write_txn.aw_sent && write_txn.w_sent) begin
        write_txn.accept_cycle = cycle;
        write_txn.start = cycle;
      end
      if (early_write != null && !early_before && early_write.aw_sent && early_write.w_sent) begin
        early_write.accept_cycle = cycle;
        early_write.start = cycle;
      end

      if (b_fire && both_before) begin
        write_txn.resp = rsp.b_resp;
        if (trace)
          $display(
              "%0d lite write 0x%03h 0x%08h strb %b resp %0d",
              cycle,
              write_txn.addr,
              write_txn.data,
              write_txn.strb,
              rsp.b_resp
          );
        write_txn.done_cycle = cycle;
        write_txn.done = 1;
        write_txn = early_write;
        early_write = null;
      end
    end
    if (read_txn != null) begin
      bit sent_before = read_txn.ar_sent;
      if (ar_fire) begin
        read_txn.ar_sent = 1;
        read_txn.accept_cycle = cycle;
        read_txn.start = cycle;
      end
      if (r_fire && sent_before) begin
        read_txn.rdata = rsp.r.data;
        read_txn.resp  = rsp.r.resp;
        if (trace)
          $display(
              "%0d lite read 0x%03h 0x%08h resp %0d", cycle, read_txn.addr, rsp.r.data, rsp.r.resp
          );
        read_txn.done_cycle = cycle;
        read_txn.done = 1;
        read_txn = null;
      end
    end
  endfunction

  function void draw_delays(ppl_tb_lite_txn txn, longint unsigned cycle);
    int unsigned order = rng.range(0, 2);
    txn.start = cycle;
    if (txn.preset) return;
    txn.aw_delay = 0;
    txn.w_delay = 0;
    txn.ready_delay = 0;
    if (!txn.eager && max_delay > 0) begin
      if (order == 1) txn.w_delay = rng.range(1, max_delay);
      if (order == 2) txn.aw_delay = rng.range(1, max_delay);
      txn.ready_delay = rng.range(0, max_delay);
      order_count[order]++;
    end
  endfunction

  function void drive_next(longint unsigned cycle);
    ppl_tb_lite_txn next;
    ppl_tb_lite_txn sender;

    if (write_txn == null && write_box.try_get(write_txn)) draw_delays(write_txn, cycle);
    if (write_txn != null && early_write == null && write_txn.aw_sent && write_txn.w_sent) begin
      if (write_box.try_peek(next) && next.early) begin
        void'(write_box.try_get(early_write));
        draw_delays(early_write, cycle);
      end
    end
    if (read_txn == null && read_box.try_get(read_txn)) begin
      read_txn.start = cycle;
      read_txn.aw_delay = 0;
      read_txn.ready_delay = 0;
      if (!read_txn.eager && max_delay > 0) begin
        read_txn.aw_delay = rng.range(0, max_delay);
        read_txn.ready_delay = rng.range(0, max_delay);
      end
    end

    drive.aw_valid = 0;
    drive.w_valid  = 0;
    drive.b_ready  = 0;
    if (write_txn != null) begin
      sender = write_txn.aw_sent ? early_write : write_txn;
      if (sender != null) begin
        drive.aw.addr  = sender.addr;
        drive.aw.prot  = 0;
        drive.aw_valid = !sender.aw_sent && cycle - sender.start >= sender.aw_delay;
      end
      sender = write_txn.w_sent ? early_write : write_txn;
      if (sender != null) begin
        drive.w.data  = sender.data;
        drive.w.strb  = sender.strb;
        drive.w_valid = !sender.w_sent && cycle - sender.start >= sender.w_delay;
      end
      drive.b_ready = write_txn.aw_sent && write_txn.w_sent &&
          cycle - write_txn.start >= write_txn.ready_delay;
    end

    drive.ar_valid = 0;
    drive.r_ready  = 0;
    if (read_txn != null) begin
      drive.ar.addr  = read_txn.addr;
      drive.ar.prot  = 0;
      drive.ar_valid = !read_txn.ar_sent && cycle - read_txn.start >= read_txn.aw_delay;
      drive.r_ready  = read_txn.ar_sent && cycle - read_txn.start >= read_txn.ready_delay;
    end
  endfunction
endclass
