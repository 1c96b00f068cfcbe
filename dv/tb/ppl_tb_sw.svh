typedef enum int {
  FindByPhase,
  FindByProducer,
  FindByIrq
} ppl_tb_find_e;

class ppl_tb_sw;
  virtual ppl_tb_if vif;
  ppl_tb_lite lite;
  ppl_tb_mem mem;
  ppl_tb_scoreboard sb;

  longint unsigned dring_base;
  longint unsigned cring_base;
  int unsigned dring_log2;
  int unsigned cring_log2;
  bit [15:0] prod;
  bit [15:0] kicked;
  bit [15:0] dring_cons;
  bit [15:0] consumed;
  bit [15:0] cons_written;

  // full counts behind prod and consumed, which wrap at 65,536
  int unsigned descriptors_posted;
  int unsigned records_consumed;

  ppl_tb_find_e find = FindByPhase;
  int unsigned consume_gap = 0;
  int unsigned cons_batch = 1;
  int unsigned producer_poll = 4;
  int unsigned wait_limit = 400000;
  bit [31:0] ctrl_irq = 0;

  // post() may ring the doorbell when the ring holds only unannounced descriptors
  bit kick_when_full = 0;
  int unsigned full_kicks;

  int unsigned records_good;
  int unsigned records_failed;
  int unsigned irq_seen;
  longint unsigned kick_cycle;
  int unsigned idle_polls;

  function new(virtual ppl_tb_if vif, ppl_tb_lite lite, ppl_tb_mem mem, ppl_tb_scoreboard sb);
    this.vif  = vif;
    this.lite = lite;
    this.mem  = mem;
    this.sb   = sb;
  endfunction

  task cycles(int unsigned count);
    repeat (count) @(posedge vif.clk);
  endtask

  task read_reg(logic [LiteAddrWidth-1:0] addr, output logic [31:0] data);
    lite.read_ok(addr, data);
  endtask

  task read_dring_cons();
    logic [31:0] value;
    read_reg(RegDringCons, value);
    if (16'(value[15:0] - dring_cons) > 16'(prod - dring_cons))
      ppl_tb_log::error($sformatf("DRING_CONS %0d is ahead of DRING_PROD %0d", value[15:0], prod));
    if (16'(value[15:0] - dring_cons) > 16'(16'(sb.fetched_count) - dring_cons))
      ppl_tb_log::error(
          $sformatf("DRING_CONS %0d with %0d descriptors returned", value[15:0], sb.fetched_count));
    dring_cons = value[15:0];
  endtask

  // with ENABLE clear nothing starts after IDLE, so the port must be quiet
  task wait_idle();
    logic [31:0] status;
    for (int unsigned polls = 0;; polls++) begin
      read_reg(RegStatus, status);
      if (status[1]) begin
        if (status[0]) ppl_tb_log::error("STATUS has BUSY and IDLE set");
        if (mem.read_outstanding() != 0 || mem.write_outstanding() != 0)
          ppl_tb_log::error("STATUS.IDLE with AXI4 bursts outstanding");
        return;
      end
      if (polls * 16 > wait_limit) begin
        ppl_tb_log::error("STATUS.IDLE never set");
        return;
      end
      cycles(16);
    end
  endtask

  // ring setup with ENABLE clear, then checked by reading back
  task setup(longint unsigned dring_base, int unsigned dring_log2, longint unsigned cring_base,
             int unsigned cring_log2);
    logic [31:0] value;
    this.dring_base = dring_base;
    this.dring_log2 = dring_log2;
    this.cring_base = cring_base;
    this.cring_log2 = cring_log2;

    lite.write_ok(RegCtrl, 0);
    wait_idle();
    mem.fill(cring_base, 4 << cring_log2, 0);
    lite.write_ok(RegDringBaseLo, 32'(dring_base));
    lite.write_ok(RegDringBaseHi, 32'(dring_base >> 32));
    lite.write_ok(RegDringSize, dring_log2);
    lite.write_ok(RegCringBaseLo, 32'(cring_base));
    lite.write_ok(RegCringBaseHi, 32'(cring_base >> 32));
    lite.write_ok(RegCringSize, cring_log2);

    expect_reg(RegDringBaseLo, 32'(dring_base) & 32'hFFFF_FFE0);
    expect_reg(RegDringBaseHi, 32'(dring_base >> 32) & 32'hFF);
    expect_reg(RegDringSize, dring_log2);
    expect_reg(RegCringBaseLo, 32'(cring_base) & 32'hFFFF_FFF0);
    expect_reg(RegCringBaseHi, 32'(cring_base >> 32) & 32'hFF);
    expect_reg(RegCringSize, cring_log2);
    expect_reg(RegDringProd, 0);
    expect_reg(RegDringCons, 0);
    expect_reg(RegCringProd, 0);
    expect_reg(RegCringCons, 0);

    sb.clear_rings(dring_base, dring_log2, cring_base, cring_log2);
    prod = 0;
    kicked = 0;
    dring_cons = 0;
    consumed = 0;
    cons_written = 0;
    descriptors_posted = 0;
    records_consumed = 0;
  endtask

  task expect_reg(logic [LiteAddrWidth-1:0] addr, logic [31:0] expected);
    logic [31:0] value;
    read_reg(addr, value);
    if (value !== expected)
      ppl_tb_log::error($sformatf(
                        "register 0x%03h reads 0x%08h, expected 0x%08h", addr, value, expected));
  endtask

  task enable(bit irq_cpl = 0, bit irq_err = 0);
    ctrl_irq = {29'b0, irq_err, irq_cpl, 1'b0};
    lite.write_ok(RegCtrl, ctrl_irq | 1);
  endtask

  task disable_engine();
    lite.write_ok(RegCtrl, ctrl_irq);
  endtask

  function int unsigned ring_size();
    return 1 << dring_log2;
  endfunction

  function bit [15:0] posted_unkicked();
    return prod - kicked;
  endfunction

  function bit dring_full();
    return 16'(prod - dring_cons) >= 16'(ring_size());
  endfunction

  // indices of one ring after its resize, which clears them in the engine
  function void restart_dring();
    prod = 0;
    kicked = 0;
    dring_cons = 0;
    descriptors_posted = 0;
  endfunction

  function void restart_cring();
    consumed = 0;
    cons_written = 0;
    records_consumed = 0;
  endfunction

  // A ring full of descriptors that were never announced drains only after a doorbell,
  // which a test that holds descriptors back must not get unasked, so post() rings it
  // only with kick_when_full set and counts it.
  task post(ppl_tb_job job);
    longint unsigned slot_addr;

    // Read DRING_CONS before any doorbell, because collecting records never refreshes it
    // and a stale copy would kick descriptors that the test is still holding back.
    if (dring_full()) read_dring_cons();
    for (int unsigned polls = 0; dring_full(); polls++) begin
      if (posted_unkicked() != 0) begin
        if (!kick_when_full) begin
          ppl_tb_log::error($sformatf(
                            "post() found the descriptor ring full with descriptors %0d to %0d not announced",
                            kicked,
                            16'(prod - 1)
                            ));
          return;
        end
        full_kicks++;
        $display("sw: descriptor ring full, DRING_PROD written to %0d by post()", prod);
        kick();
      end
      if (polls * 8 > wait_limit) begin
        ppl_tb_log::error("descriptor ring never drained");
        return;
      end
      cycles(8);
      read_dring_cons();
    end

    job.index = prod;
    slot_addr = dring_base + 32 * longint'(prod % ring_size());
    for (int w = 0; w < 8; w++) mem.write_word(slot_addr + 4 * w, job.desc[32*w+:32]);
    sb.add(job);
    prod++;
    descriptors_posted++;
  endtask

  task kick();
    ppl_tb_lite_txn txn = new();
    sb.posted_limit = prod;
    txn.write = 1;
    txn.addr = RegDringProd;
    txn.data = 32'(prod);
    lite.submit(txn);
    if (txn.resp != RespOkay) ppl_tb_log::error("DRING_PROD write failed");
    kick_cycle = txn.accept_cycle;
    kicked = prod;
  endtask

  function bit in_dring(longint unsigned addr);
    return addr >= dring_base && addr < dring_base + (longint'(32) << dring_log2);
  endfunction

  function bit in_cring(longint unsigned addr);
    return addr >= cring_base && addr < cring_base + (longint'(16) << cring_log2);
  endfunction

  function bit expected_phase(bit [15:0] number);
    return !number[cring_log2];
  endfunction

  function longint unsigned slot_addr(bit [15:0] number);
    return cring_base + 16 * longint'(number % (1 << cring_log2));
  endfunction

  function bit [127:0] slot_bits(bit [15:0] number);
    bit [127:0] bits;
    for (int w = 0; w < 4; w++) bits[32*w+:32] = mem.read_word(slot_addr(number) + 4 * w);
    return bits;
  endfunction

  function bit slot_phase(bit [15:0] number);
    return mem.read_word(slot_addr(number)) & 1;
  endfunction

  function bit new_record();
    return slot_phase(consumed) == expected_phase(consumed);
  endfunction

  function bit [15:0] pending();
    return kicked - consumed;
  endfunction

  task consume(bit failed);
    bit [127:0] bits = slot_bits(consumed);
    sb.check_record(records_consumed, failed, bits);
    if (failed) begin
      // mark the slot with this lap's phase, or it looks filled two laps on
      bits[0] = expected_phase(consumed);
      mem.write_word(slot_addr(consumed), bits[31:0]);
      records_failed++;
    end else begin
      records_good++;
    end
    consumed++;
    records_consumed++;
    if (consume_gap > 0) cycles(consume_gap);
    if (16'(consumed - cons_written) >= 16'(cons_batch)) free_records();
  endtask

  task free_records();
    sb.cring_cons = consumed;
    lite.write_ok(RegCringCons, 32'(consumed));
    cons_written = consumed;
  endtask

  task producer_pass(output int unsigned handled);
    logic [31:0] value;
    bit   [15:0] producer;
    handled = 0;
    read_reg(RegCringProd, value);
    producer = value[15:0];
    if (value[31:16] != 0) ppl_tb_log::error($sformatf("CRING_PROD reads 0x%08h", value));

    // A record found by its phase can be ahead of CRING_PROD until its write response
    // returns, by at most the records whose writes are in flight.
    if ($signed(16'(producer - consumed)) < 0) begin
      if (16'(consumed - producer) > 16'(ppl_pkg::DefaultCfg.max_writes))
        ppl_tb_log::error($sformatf(
                          "CRING_PROD %0d lags %0d records found by phase", producer, consumed));
      return;
    end
    if (16'(producer - consumed) > pending()) begin
      ppl_tb_log::error(
          $sformatf("CRING_PROD %0d ahead of the %0d records due", producer, consumed + pending()));
      return;
    end
    if (16'(producer - consumed) > 16'(16'(sb.records_acked) - consumed))
      ppl_tb_log::error($sformatf("CRING_PROD %0d counts a record before its response", producer));
    while (16'(producer - consumed) != 0) begin
      consume(slot_phase(consumed) != expected_phase(consumed));
      handled++;
    end
  endtask

  task service(output int unsigned handled);
    int unsigned more;
    handled = 0;
    if (find == FindByIrq) begin
      logic [31:0] status;
      if (!vif.irq) return;
      irq_seen++;
      read_reg(RegIrqStatus, status);
      lite.write_ok(RegIrqStatus, status);
    end
    if (find == FindByPhase) begin
      while (pending() != 0 && new_record()) begin
        consume(0);
        handled++;
      end
      idle_polls = (handled == 0) ? idle_polls + 1 : 0;
      if (pending() == 0 || idle_polls < producer_poll) begin
        if (consumed != cons_written) free_records();
        return;
      end
      idle_polls = 0;
    end
    producer_pass(more);
    handled += more;
    if (consumed != cons_written) free_records();
  endtask

  // post, kick and collect until every job has its record
  task run_jobs(ppl_tb_job jobs[$], int unsigned batch = 0);
    int unsigned next = 0;
    int unsigned quiet = 0;
    if (batch == 0) batch = jobs.size();
    while (next < jobs.size() || pending() != 0) begin
      int unsigned handled;
      if (next < jobs.size() && !dring_full()) begin
        for (int unsigned k = 0; k < batch && next < jobs.size(); k++) begin
          if (dring_full() && k > 0) break;
          post(jobs[next]);
          next++;
        end
        kick();
      end else if (next < jobs.size()) begin
        read_dring_cons();
      end
      service(handled);
      if (handled == 0) begin
        quiet += 8;
        cycles(8);
      end else begin
        quiet = 0;
      end
      if (quiet > wait_limit) begin
        ppl_tb_log::error($sformatf(
                          "no record for %0d cycles with %0d jobs pending, %0d of %0d records in",
                          quiet,
                          pending(),
                          records_consumed,
                          descriptors_posted
                          ));
        return;
      end
    end
  endtask
endclass
