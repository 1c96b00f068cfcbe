module tb_ppl_regs;
  import ppl_pkg::*;

  localparam int unsigned MaxCycles = 400_000;
  localparam int TrafficLength = 1500;
  localparam int ResetRounds = 6;
  localparam int AfterResetLength = 50;

  // Planned counts: the accesses of the directed blocks in order (the last two reads follow
  // every reset), and the random operations of the runs that are not cut by a reset. A random
  // operation is a read, a write or both and plans one response.
  localparam int DirectedPlanned = 21 + 23 + 28 + 20 + 27 + 168 + 30 + 18 + 2 * ResetRounds;
  localparam int RandomPlanned = 2 * TrafficLength + ResetRounds * AfterResetLength;
  localparam int ResponsesPlanned = DirectedPlanned + RandomPlanned;

  typedef enum int {
    AwFirst,
    WFirst,
    Together
  } order_e;

  typedef struct {
    logic [11:0] addr;
    logic [31:0] data;
    logic [3:0]  strb;
  } write_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } read_t;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  lite_req_t req;
  lite_rsp_t rsp;
  ppl_regs_cfg_t cfg;
  ppl_regs_status_t status;
  logic irq;

  always #1 clk = !clk;

  initial #0.2 rst_n = 1'b0;

  ppl_regs dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .lite_req_i(req),
      .lite_rsp_o(rsp),
      .cfg_o     (cfg),
      .status_i  (status),
      .irq_o     (irq)
  );

  `include "tb_ppl_check.svh"

  // reference model of the register map
  bit m_enable, m_cpl_en, m_err_en;
  logic [39:0] m_dring_base, m_cring_base;
  logic [3:0] m_dring_log2, m_cring_log2;
  logic [15:0] m_dring_prod, m_cring_cons;
  bit m_irq_cpl, m_irq_err, m_write_err;
  logic [15:0] m_first_index, m_err_count;
  bit m_dring_clear, m_cring_clear;

  function automatic void model_reset();
    m_enable = 0;
    m_cpl_en = 0;
    m_err_en = 0;
    m_dring_base = '0;
    m_cring_base = '0;
    m_dring_log2 = 4;
    m_cring_log2 = 4;
    m_dring_prod = '0;
    m_cring_cons = '0;
    m_irq_cpl = 0;
    m_irq_err = 0;
    m_write_err = 0;
    m_first_index = '0;
    m_err_count = '0;
    m_dring_clear = 0;
    m_cring_clear = 0;
  endfunction

  function automatic read_t model_read(logic [11:0] addr, ppl_regs_status_t st);
    read_t r;
    r.resp = RespOkay;
    r.data = '0;
    case (addr & 12'hFFC)
      12'h000: r.data = 32'h5050_4C46;
      12'h004: r.data = 32'h0001_0000;
      12'h008: r.data = {29'd0, m_err_en, m_cpl_en, m_enable};
      12'h00C: r.data = {30'd0, st.idle, st.busy};
      12'h010: r.data = {m_dring_base[31:5], 5'd0};
      12'h014: r.data = {24'd0, m_dring_base[39:32]};
      12'h018: r.data = {28'd0, m_dring_log2};
      12'h01C: r.data = {16'd0, m_dring_prod};
      12'h020: r.data = {16'd0, st.dring_cons};
      12'h030: r.data = {m_cring_base[31:4], 4'd0};
      12'h034: r.data = {24'd0, m_cring_base[39:32]};
      12'h038: r.data = {28'd0, m_cring_log2};
      12'h03C: r.data = {16'd0, st.cring_prod};
      12'h040: r.data = {16'd0, m_cring_cons};
      12'h050: r.data = {30'd0, m_irq_err, m_irq_cpl};
      12'h054: r.data = {m_first_index, 15'd0, m_write_err};
      12'h058: r.data = {16'd0, m_err_count};
      default: r.resp = RespSlvErr;
    endcase
    return r;
  endfunction

  function automatic logic [31:0] merge(logic [31:0] old_value, write_t w);
    logic [31:0] v = old_value;
    for (int b = 0; b < 4; b++) if (w.strb[b]) v[8*b+:8] = w.data[8*b+:8];
    return v;
  endfunction

  // a write and the hardware events of the same edge, the hardware set winning
  function automatic logic [1:0] model_commit(write_t w, ppl_regs_status_t st);
    read_t old_value = model_read(w.addr, st);
    logic [31:0] v = merge(old_value.data, w);
    bit ring_ok = !m_enable && st.idle;
    bit clear_err = 0;
    case (w.addr & 12'hFFC)
      12'h008: begin
        m_enable = v[0];
        m_cpl_en = v[1];
        m_err_en = v[2];
      end
      12'h010: if (ring_ok) m_dring_base[31:5] = v[31:5];
      12'h014: if (ring_ok) m_dring_base[39:32] = v[7:0];
      12'h018:
      if (ring_ok && w.strb[0] && w.data[3:0] >= 1 && w.data[3:0] <= 12) begin
        m_dring_log2  = w.data[3:0];
        m_dring_prod  = '0;
        m_dring_clear = 1;
      end
      12'h01C: m_dring_prod = v[15:0];
      12'h030: if (ring_ok) m_cring_base[31:4] = v[31:4];
      12'h034: if (ring_ok) m_cring_base[39:32] = v[7:0];
      12'h038:
      if (ring_ok && w.strb[0] && w.data[3:0] >= 1 && w.data[3:0] <= 12) begin
        m_cring_log2  = w.data[3:0];
        m_cring_cons  = '0;
        m_cring_clear = 1;
      end
      12'h040: m_cring_cons = v[15:0];
      12'h050: begin
        if (w.strb[0] && w.data[0]) m_irq_cpl = 0;
        if (w.strb[0] && w.data[1]) m_irq_err = 0;
      end
      12'h054: begin
        clear_err = w.strb[0] && w.data[0];
        if (clear_err) m_write_err = 0;
      end
      default: ;
    endcase
    return old_value.resp;
  endfunction

  function automatic void model_hardware(ppl_regs_status_t st);
    if (st.cpl_done) m_irq_cpl = 1;
    if (st.cpl_error) begin
      m_irq_err = 1;
      if (!m_write_err) m_first_index = st.cpl_error_index;
      m_write_err = 1;
      m_err_count++;
    end
  endfunction

  // monitor, sampled at every rising edge
  bit aw_taken, w_taken, b_taken, ar_taken, r_taken, b_valid_before;
  ppl_regs_status_t status_at_edge;
  write_t aw_pending[$];
  write_t w_pending[$];
  logic [1:0] b_expected[$];
  read_t r_expected[$];
  int commits = 0;
  int race_irq = 0;
  int race_first_index = 0;
  int race_read_write = 0;
  int reads_done = 0;
  int writes_done = 0;
  logic [11:0] ar_addr_at_edge;
  logic [11:0] last_commit_addr;
  logic [31:0] last_rdata;
  logic [1:0] last_rresp, last_bresp;
  int dring_clears = 0;
  int cring_clears = 0;
  int directed_accesses = 0;
  int random_operations = 0;
  int responses_compared = 0;
  bit in_random = 0;
  bit traffic_cut = 0;

  always @(posedge clk) begin
    count_cycle();
    aw_taken = req.aw_valid && rsp.aw_ready;
    w_taken = req.w_valid && rsp.w_ready;
    b_taken = req.b_ready && rsp.b_valid;
    ar_taken = req.ar_valid && rsp.ar_ready;
    r_taken = req.r_ready && rsp.r_valid;
    b_valid_before = rsp.b_valid;
    status_at_edge = status;
    ar_addr_at_edge = req.ar.addr;
    if (rst_n) begin
      if (aw_taken) aw_pending.push_back('{req.aw.addr, 'x, 'x});
      if (w_taken) w_pending.push_back('{'0, req.w.data, req.w.strb});
      if (b_taken) begin
        check(b_expected.size() != 0, "B without a write");
        if (b_expected.size() != 0) begin
          check(rsp.b_resp == b_expected.pop_front(), "B response");
          responses_compared++;
        end
        last_bresp = rsp.b_resp;
        writes_done++;
      end
      if (r_taken) begin
        read_t e;
        check(r_expected.size() != 0, "R without a read");
        if (r_expected.size() != 0) begin
          e = r_expected.pop_front();
          check(rsp.r.resp == e.resp, "R response");
          check(rsp.r.data == e.data, $sformatf("R data %h expected %h", rsp.r.data, e.data));
          responses_compared++;
        end
        last_rdata = rsp.r.data;
        last_rresp = rsp.r.resp;
        reads_done++;
      end
    end
  end

  // model update and output comparison, just after the edge settles
  always @(negedge clk) begin
    #0.2;
    if (!rst_n) begin
      model_reset();
      aw_pending.delete();
      w_pending.delete();
      b_expected.delete();
      r_expected.delete();
      check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready && !rsp.b_valid && !rsp.r_valid && !irq,
            "quiet in reset");
    end else begin
      automatic bit commit = rsp.b_valid && (!b_valid_before || b_taken);
      m_dring_clear = 0;
      m_cring_clear = 0;
      if (ar_taken) r_expected.push_back(model_read(ar_addr_at_edge, status_at_edge));
      if (commit) begin
        write_t w;
        check(aw_pending.size() != 0 && w_pending.size() != 0, "B before AW and W");
        if (aw_pending.size() != 0 && w_pending.size() != 0) begin
          w = w_pending.pop_front();
          w.addr = aw_pending.pop_front().addr;
          b_expected.push_back(model_commit(w, status_at_edge));
          last_commit_addr = w.addr & 12'hFFC;
          if ((w.addr & 12'hFFC) == 12'h050 && (status_at_edge.cpl_done ||
                                                 status_at_edge.cpl_error) && w.data[1:0] != 0)
            race_irq++;
          if ((w.addr & 12'hFFC) == 12'h054 && status_at_edge.cpl_error && w.data[0]) begin
            race_first_index++;
          end
          if (ar_taken && (ar_addr_at_edge & 12'hFFC) == last_commit_addr) race_read_write++;
          commits++;
        end
      end
      model_hardware(status_at_edge);
      if (cfg.dring_clear) dring_clears++;
      if (cfg.cring_clear) cring_clears++;

      check(cfg.enable == m_enable, "cfg enable");
      check(cfg.dring_base == m_dring_base && cfg.cring_base == m_cring_base, "cfg bases");
      check(cfg.dring_log2 == m_dring_log2 && cfg.cring_log2 == m_cring_log2, "cfg sizes");
      check(cfg.dring_prod == m_dring_prod, "cfg dring_prod");
      check(cfg.cring_cons == m_cring_cons, "cfg cring_cons");
      check(cfg.dring_clear == m_dring_clear && cfg.cring_clear == m_cring_clear, "clear pulses");
      check(irq == ((m_irq_cpl && m_cpl_en) || (m_irq_err && m_err_en)), "irq");
    end
  end

  // bus drivers, all changes on the falling edge
  int ready_percent = 70;

  initial begin
    req = '0;
    forever begin
      @(negedge clk);
      req.b_ready = rst_n && ($urandom_range(99) < ready_percent);
      req.r_ready = rst_n && ($urandom_range(99) < ready_percent);
    end
  end

  task automatic random_gap(int max_gap);
    repeat ($urandom_range(max_gap)) @(negedge clk);
  endtask

  task automatic send_aw(logic [11:0] addr);
    req.aw_valid = 1'b1;
    req.aw.addr  = addr;
    req.aw.prot  = 3'($urandom);
    do @(negedge clk); while (!aw_taken);
    req.aw_valid = 1'b0;
    req.aw = lite_ax_t'($urandom);
  endtask

  task automatic send_w(logic [31:0] data, logic [3:0] strb);
    req.w_valid = 1'b1;
    req.w.data  = data;
    req.w.strb  = strb;
    do @(negedge clk); while (!w_taken);
    req.w_valid = 1'b0;
    req.w = lite_w_t'($urandom);
  endtask

  task automatic write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = 4'hF,
                       order_e order = order_e'($urandom_range(2)), int max_gap = 3);
    int target = writes_done + 1;
    case (order)
      AwFirst: begin
        send_aw(addr);
        random_gap(max_gap);
        send_w(data, strb);
      end
      WFirst: begin
        send_w(data, strb);
        random_gap(max_gap);
        send_aw(addr);
      end
      default:
      fork
        send_aw(addr);
        send_w(data, strb);
      join
    endcase
    while (writes_done < target) @(negedge clk);
    if (!in_random) directed_accesses++;
  endtask

  task automatic read(logic [11:0] addr, int max_gap = 2);
    int target = reads_done + 1;
    random_gap(max_gap);
    req.ar_valid = 1'b1;
    req.ar.addr  = addr;
    req.ar.prot  = 3'($urandom);
    do @(negedge clk); while (!ar_taken);
    req.ar_valid = 1'b0;
    req.ar = lite_ax_t'($urandom);
    while (reads_done < target) @(negedge clk);
    if (!in_random) directed_accesses++;
  endtask

  // hardware side of the status port, left alone while a directed check drives it
  int pulse_percent = 0;
  bit status_hold = 0;

  initial begin
    status = '0;
    status.idle = 1'b1;
    forever begin
      @(negedge clk);
      if (!status_hold) begin
        status.cpl_done = rst_n && ($urandom_range(99) < pulse_percent);
        status.cpl_error = status.cpl_done && ($urandom_range(2) == 0);
        status.cpl_error_index = 16'($urandom);
        if ($urandom_range(15) == 0) status.dring_cons = 16'($urandom);
        if ($urandom_range(15) == 0) status.cring_prod = 16'($urandom);
      end
    end
  end

  task automatic expect_read(logic [11:0] addr, logic [31:0] value, string what);
    read(addr, 0);
    check(last_rresp == RespOkay && last_rdata == value, $sformatf(
          "%s: read 0x%08h, expected 0x%08h", what, last_rdata, value));
  endtask

  task automatic expect_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb, string what);
    write(addr, data, strb);
    check(last_bresp == RespOkay, $sformatf("%s: OKAY", what));
  endtask

  // The AR handshake and a hardware update share one edge. A pulse is sampled by that edge, and
  // a field from another unit's register changes just after it, as that register would.
  task automatic read_at_update(logic [11:0] addr, ppl_regs_status_t after, bit pulse);
    int target = reads_done + 1;
    @(negedge clk);
    req.ar_valid = 1'b1;
    req.ar.addr  = addr;
    if (pulse) begin
      status.cpl_done = after.cpl_done;
      status.cpl_error = after.cpl_error;
      status.cpl_error_index = after.cpl_error_index;
    end
    @(posedge clk);
    #0.1;
    check(ar_taken, "read taken at the update edge");
    if (pulse) begin
      status.cpl_done  = 1'b0;
      status.cpl_error = 1'b0;
    end else begin
      status = after;
    end
    @(negedge clk);
    req.ar_valid = 1'b0;
    while (reads_done < target) @(negedge clk);
    directed_accesses++;
  endtask

  localparam logic [11:0] Mapped[17] = '{
      12'h000,
      12'h004,
      12'h008,
      12'h00C,
      12'h010,
      12'h014,
      12'h018,
      12'h01C,
      12'h020,
      12'h030,
      12'h034,
      12'h038,
      12'h03C,
      12'h040,
      12'h050,
      12'h054,
      12'h058
  };

  function automatic logic [11:0] random_addr();
    if ($urandom_range(7) == 0) return 12'($urandom) & 12'hFFC;
    return Mapped[$urandom_range(16)];
  endfunction

  function automatic logic [31:0] random_data(logic [11:0] addr);
    logic [31:0] d = $urandom;
    if ((addr == 12'h018 || addr == 12'h038) && $urandom_range(3) != 0) d = 32'($urandom_range(15));
    if (addr == 12'h008 && $urandom_range(3) != 0) d[0] = 1'b0;
    return d;
  endfunction

  task automatic random_traffic(int count);
    in_random = 1;
    repeat (count) begin
      logic [11:0] addr = random_addr();
      logic [ 3:0] strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
      case ($urandom_range(
          3
      ))
        0: write(addr, random_data(addr), strb);
        1: read(addr);
        default:
        fork
          write(addr, random_data(addr), strb);
          read(($urandom_range(1) == 0) ? addr : random_addr(), 4);
        join
      endcase
      if ($urandom_range(7) == 0) status.idle = !status.idle;
      status.busy = !status.idle && ($urandom_range(1) == 1);
      if (!traffic_cut) random_operations++;
    end
    in_random = 0;
  endtask

  task automatic apply_reset();
    @(negedge clk);
    rst_n = 1'b0;
    req.aw_valid = 1'b0;
    req.w_valid = 1'b0;
    req.ar_valid = 1'b0;
    repeat (3) @(negedge clk);
    check(!rsp.aw_ready && !rsp.w_ready && !rsp.ar_ready && !rsp.b_valid && !rsp.r_valid,
          "handshakes low in reset");
    rst_n = 1'b1;
    #0.1;
    check(rsp.aw_ready && rsp.w_ready && rsp.ar_ready, "ready in the first cycle after reset");
  endtask

  initial begin
    read_t r;
    req = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    #0.1;
    check(rsp.aw_ready && rsp.w_ready && rsp.ar_ready, "ready in the first cycle after reset");

    // first-cycle access and reset values
    read(12'h000, 0);
    foreach (Mapped[i]) read(Mapped[i]);
    read(12'h024);
    read(12'h05C);
    read(12'hFFC);

    // unmapped and read-only writes
    write(12'h024, '1);
    write(12'h000, '1);
    write(12'h00C, '1);
    write(12'h03C, '1);
    write(12'h058, '1);
    write(12'h100, '1);
    foreach (Mapped[i]) read(Mapped[i]);

    // ring registers with the engine idle and disabled
    write(12'h010, 32'hFFFF_FFFF, 4'hF, AwFirst);
    write(12'h014, 32'h1234_56AB, 4'hF, WFirst);
    write(12'h030, 32'hDEAD_BEEF, 4'hF, Together);
    write(12'h034, 32'h0000_00CD);
    write(12'h01C, 32'h0000_0009);
    write(12'h018, 32'h0000_0006);
    write(12'h018, 32'h0000_000D);
    write(12'h018, 32'h0000_0000);
    write(12'h040, 32'h0000_0003);
    write(12'h038, 32'h0000_000C);
    write(12'h038, 32'h0000_0001);
    foreach (Mapped[i]) read(Mapped[i]);

    // byte strobes
    write(12'h010, 32'h0000_0000, 4'b0100);
    write(12'h01C, 32'hAAAA_5555, 4'b0010);
    write(12'h018, 32'h0000_0003, 4'b1110);
    foreach (Mapped[i]) read(Mapped[i]);

    // geometry frozen while enabled or not idle
    write(12'h008, 32'h1);
    write(12'h010, 32'h0000_1000);
    write(12'h018, 32'h2);
    write(12'h038, 32'h2);
    write(12'h01C, 32'h77);
    write(12'h040, 32'h55);
    write(12'h008, 32'h0);
    status.idle = 1'b0;
    status.busy = 1'b1;
    write(12'h014, 32'h0000_0011);
    write(12'h038, 32'h3);
    status.idle = 1'b1;
    status.busy = 1'b0;
    write(12'h038, 32'h3);
    foreach (Mapped[i]) read(Mapped[i]);

    // interrupt bits and clear races
    write(12'h008, 32'h6);
    pulse_percent = 100;
    repeat (5) @(negedge clk);
    for (int i = 0; i < 40; i++) begin
      write(12'h050, 32'h3);
      write(12'h054, 32'h1);
      read(12'h054);
      read(12'h050);
    end
    pulse_percent = 0;
    repeat (3) @(negedge clk);
    write(12'h050, 32'h1);
    read(12'h050);
    write(12'h054, 32'h1);
    read(12'h054);
    write(12'h050, 32'h2);
    read(12'h050);
    read(12'h058);

    // writes with every strobe clear
    begin
      logic [31:0] size_word, cring_size_word;
      int clears;
      status.idle = 1'b1;
      status.busy = 1'b0;
      write(12'h008, 32'h0);
      write(12'h01C, 32'h0000_0105);
      write(12'h040, 32'h0000_0203);
      read(12'h018, 0);
      size_word = last_rdata;
      read(12'h038, 0);
      cring_size_word = last_rdata;
      clears = dring_clears + cring_clears;
      expect_write(12'h018, 32'h0000_0005, 4'b0000, "DRING_SIZE without strobes");
      expect_write(12'h038, 32'h0000_0005, 4'b0000, "CRING_SIZE without strobes");
      expect_write(12'h01C, 32'h0000_FFFF, 4'b0000, "DRING_PROD without strobes");
      expect_write(12'h040, 32'h0000_FFFF, 4'b0000, "CRING_CONS without strobes");
      expect_write(12'h008, 32'h0000_0007, 4'b0000, "CTRL without strobes");
      check(dring_clears + cring_clears == clears, "no index cleared without strobes");
      expect_read(12'h018, size_word, "DRING_SIZE kept");
      expect_read(12'h038, cring_size_word, "CRING_SIZE kept");
      expect_read(12'h01C, 32'h0000_0105, "DRING_PROD kept");
      expect_read(12'h040, 32'h0000_0203, "CRING_CONS kept");
      expect_read(12'h008, 32'h0000_0000, "CTRL kept");
      expect_write(12'h018, 32'h0000_AA05, 4'b1110, "DRING_SIZE without byte 0");
      expect_read(12'h018, size_word, "DRING_SIZE kept without byte 0");
      expect_read(12'h01C, 32'h0000_0105, "DRING_PROD kept without byte 0");
      check(dring_clears + cring_clears == clears, "no index cleared without byte 0");

      // each byte of an index alone
      expect_write(12'h01C, 32'h0000_AA77, 4'b0001, "DRING_PROD byte 0");
      expect_read(12'h01C, 32'h0000_0177, "DRING_PROD byte 0 alone");
      expect_write(12'h040, 32'h0000_BB66, 4'b0010, "CRING_CONS byte 1");
      expect_read(12'h040, 32'h0000_BB03, "CRING_CONS byte 1 alone");
      expect_write(12'h018, 32'h0000_0005, 4'b0001, "DRING_SIZE byte 0");
      expect_read(12'h018, 32'h0000_0005, "DRING_SIZE from byte 0");
      expect_read(12'h01C, 32'h0000_0000, "DRING_PROD cleared by the size write");

      // status bits kept by a clearing write without strobes
      status_hold = 1;
      @(negedge clk);
      status.cpl_done = 1'b1;
      status.cpl_error = 1'b1;
      status.cpl_error_index = 16'h4321;
      @(negedge clk);
      status.cpl_done  = 1'b0;
      status.cpl_error = 1'b0;
      expect_write(12'h050, 32'h0000_0003, 4'b0000, "IRQ_STATUS without strobes");
      expect_write(12'h054, 32'h0000_0001, 4'b0000, "ERR_STATUS without strobes");
      expect_read(12'h050, 32'h0000_0003, "IRQ_STATUS kept");
      expect_read(12'h054, 32'h4321_0001, "ERR_STATUS kept");
      write(12'h024, 32'hFFFF_FFFF, 4'b0000);
      check(last_bresp == RespSlvErr, "unlisted offset without strobes: SLVERR");
    end

    // reads at the edge of a hardware update
    begin
      ppl_regs_status_t after;
      logic [15:0] count;
      write(12'h050, 32'h3);
      write(12'h054, 32'h1);
      read(12'h058, 0);
      count = last_rdata[15:0];
      expect_read(12'h050, 32'h0, "IRQ_STATUS cleared");
      after = status;
      after.cpl_done = 1'b1;
      after.cpl_error = 1'b1;
      after.cpl_error_index = 16'h5A5A;
      read_at_update(12'h050, after, 1);
      check(last_rdata == 32'h0, $sformatf("IRQ_STATUS before the update (0x%08h)", last_rdata));
      expect_read(12'h050, 32'h3, "IRQ_STATUS after the update");
      read_at_update(12'h058, after, 1);
      check(last_rdata == 32'(count + 16'd1), $sformatf(
            "ERR_COUNT before the update (0x%08h)", last_rdata));
      expect_read(12'h058, 32'(count + 16'd2), "ERR_COUNT after the update");
      write(12'h054, 32'h1);
      expect_read(12'h054, 32'h5A5A_0000, "ERR_STATUS cleared");
      after.cpl_error_index = 16'hC3C3;
      read_at_update(12'h054, after, 1);
      check(last_rdata == 32'h5A5A_0000, $sformatf(
            "ERR_STATUS before the update (0x%08h)", last_rdata));
      expect_read(12'h054, 32'hC3C3_0001, "ERR_STATUS after the update");

      status.dring_cons = 16'h1234;
      status.cring_prod = 16'h0FED;
      status.idle = 1'b1;
      status.busy = 1'b0;
      after = status;
      after.dring_cons = 16'h1235;
      read_at_update(12'h020, after, 0);
      check(last_rdata == 32'h1234, $sformatf("DRING_CONS before the update (0x%08h)", last_rdata));
      expect_read(12'h020, 32'h1235, "DRING_CONS after the update");
      after.cring_prod = 16'h0FEE;
      read_at_update(12'h03C, after, 0);
      check(last_rdata == 32'h0FED, $sformatf("CRING_PROD before the update (0x%08h)", last_rdata));
      expect_read(12'h03C, 32'h0FEE, "CRING_PROD after the update");
      after.idle = 1'b0;
      after.busy = 1'b1;
      read_at_update(12'h00C, after, 0);
      check(last_rdata == 32'h2, $sformatf("STATUS before the update (0x%08h)", last_rdata));
      expect_read(12'h00C, 32'h1, "STATUS after the update");
      status.idle = 1'b1;
      status.busy = 1'b0;
      status_hold = 0;
    end

    // random traffic with hardware pulses
    pulse_percent = 20;
    ready_percent = 50;
    random_traffic(TrafficLength);
    pulse_percent = 60;
    ready_percent = 90;
    random_traffic(TrafficLength);

    // reset in the middle of traffic
    for (int k = 0; k < ResetRounds; k++) begin
      traffic_cut = 1;
      fork
        begin
          random_traffic(1000);
        end
        begin
          repeat ($urandom_range(20, 300)) @(negedge clk);
        end
      join_any
      disable fork;
      traffic_cut = 0;
      in_random   = 0;
      apply_reset();
      read(12'h008, 0);
      read(12'h050, 0);
      random_traffic(AfterResetLength);
    end

    check(race_irq > 10, $sformatf("irq clear races hit (%0d)", race_irq));
    check(race_first_index > 5, $sformatf("first index races hit (%0d)", race_first_index));
    check(race_read_write > 10, $sformatf("read and write races hit (%0d)", race_read_write));
    $display("commits %0d, irq races %0d, first index races %0d, read-write races %0d", commits,
             race_irq, race_first_index, race_read_write);
    $display(
        "regs: %0d directed accesses closed (%0d planned), %0d random operations closed (%0d planned), %0d responses compared (%0d planned)",
        directed_accesses, DirectedPlanned, random_operations, RandomPlanned, responses_compared,
        ResponsesPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
