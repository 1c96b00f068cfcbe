module dma_axi_mem
  import ppl_pkg::*;
  import dma_tb_pkg::*;
(
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t req_i,
    output axi_rsp_t rsp_o
);

  axi_rsp_t rsp_q;

  // an AR at the stall address waits until the testbench lets it go
  always_comb begin
    rsp_o = rsp_q;
    rsp_o.ar_ready = rsp_q.ar_ready && !(ar_stall && req_i.ar.addr == ar_stall_addr);
  end

  typedef struct {
    addr_t addr;
    int len;
    longint unsigned due;
  } burst_s;

  burst_s read_bursts[$];
  int r_beat;

  burst_s aw_accepted[int];
  longint unsigned w_done_cycle[int];
  int aw_count;
  int w_burst;
  int w_beat;
  int b_scheduled;
  int b_done;
  burst_s b_pending[$];

  // channel stability
  bit ar_waiting;
  bit aw_waiting;
  bit w_waiting;
  axi_ax_t ar_last;
  axi_ax_t aw_last;
  axi_w_t w_last;

  function automatic int latency();
    return int'($urandom_range(latency_max, latency_min));
  endfunction

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic void check_ax(axi_ax_t ax, string name);
    check(ax.id == 0, $sformatf("%s id %0d", name, ax.id));
    check(ax.size == 3'd4, $sformatf("%s size %0d", name, ax.size));
    check(ax.burst == 2'b01, $sformatf("%s burst %0d", name, ax.burst));
    check(ax.cache == 4'b0011, $sformatf("%s cache %b", name, ax.cache));
    check(ax.lock == 0 && ax.prot == 0 && ax.qos == 0, $sformatf("%s lock, prot or qos set", name));
    check(ax.len <= 15, $sformatf("%s len %0d", name, ax.len));
    check(ax.addr[3:0] == 0, $sformatf("%s address %h not aligned", name, ax.addr));
    check(int'(ax.addr[7:4]) + int'(ax.len) <= 15, $sformatf(
          "%s at %h, len %0d crosses 256 bytes", name, ax.addr, ax.len));
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_bursts.delete();
      aw_accepted.delete();
      w_done_cycle.delete();
      b_pending.delete();
      r_beat = 0;
      aw_count = 0;
      w_burst = 0;
      w_beat = 0;
      b_scheduled = 0;
      b_done = 0;
      ar_waiting = 0;
      aw_waiting = 0;
      w_waiting = 0;
      rsp_q <= '0;
    end else begin
      // handshakes held until taken
      if (ar_waiting) begin
        check(req_i.ar_valid && req_i.ar == ar_last, "AR dropped or changed before ready");
      end
      if (aw_waiting) begin
        check(req_i.aw_valid && req_i.aw == aw_last, "AW dropped or changed before ready");
      end
      if (w_waiting) begin
        check(req_i.w_valid && req_i.w == w_last, "W dropped or changed before ready");
      end
      ar_waiting = req_i.ar_valid && !rsp_o.ar_ready;
      aw_waiting = req_i.aw_valid && !rsp_o.aw_ready;
      w_waiting = req_i.w_valid && !rsp_o.w_ready;
      ar_last = req_i.ar;
      aw_last = req_i.aw;
      w_last = req_i.w;

      // read address
      if (req_i.ar_valid && rsp_o.ar_ready) begin
        burst_s burst;
        check_ax(req_i.ar, "AR");
        burst.addr = req_i.ar.addr;
        burst.len  = int'(req_i.ar.len);
        burst.due  = cycle + longint'(latency());
        if (read_bursts.size() > 0 && read_bursts[$].due > burst.due) begin
          burst.due = read_bursts[$].due;
        end
        read_bursts.push_back(burst);
        check(read_bursts.size() <= MaxOutstanding, $sformatf(
              "%0d reads outstanding", read_bursts.size()));
      end

      // read data
      if (rsp_o.r_valid && req_i.r_ready) begin
        if (r_beat == read_bursts[0].len) begin
          void'(read_bursts.pop_front());
          r_beat = 0;
        end else begin
          r_beat++;
        end
      end
      if (!rsp_o.r_valid || req_i.r_ready) begin
        if (read_bursts.size() > 0 && read_bursts[0].due <= cycle && chance(r_valid_pct)) begin
          automatic addr_t addr = read_bursts[0].addr + addr_t'(r_beat * BeatBytes);
          rsp_q.r_valid <= 1'b1;
          rsp_q.r.id    <= '0;
          rsp_q.r.data  <= memory_word(addr);
          rsp_q.r.resp  <= read_resp(addr);
          rsp_q.r.last  <= (r_beat == read_bursts[0].len);
        end else begin
          rsp_q.r_valid <= 1'b0;
        end
      end

      // write data never ahead of its address
      if (req_i.w_valid) begin
        check(w_burst < aw_count + int'(req_i.aw_valid), "W beat presented before its AW");
      end

      // write address
      if (req_i.aw_valid && rsp_o.aw_ready) begin
        burst_s burst;
        check_ax(req_i.aw, "AW");
        burst.addr = req_i.aw.addr;
        burst.len = int'(req_i.aw.len);
        burst.due = cycle;
        aw_accepted[aw_count] = burst;
        aw_count++;
        check(aw_count - b_done <= MaxOutstanding, $sformatf(
              "%0d writes outstanding", aw_count - b_done));
      end

      if (req_i.w_valid && rsp_o.w_ready) begin
        addr_t base;
        int len;
        if (aw_accepted.exists(w_burst)) begin
          base = aw_accepted[w_burst].addr;
          len  = aw_accepted[w_burst].len;
        end else begin
          base = req_i.aw.addr;
          len  = int'(req_i.aw.len);
        end
        begin
          automatic addr_t addr = base + addr_t'(w_beat * BeatBytes);
          memory[addr] = merge(memory_word(addr), req_i.w.data, req_i.w.strb);
        end
        check(req_i.w.last == (w_beat == len), $sformatf(
              "WLAST %0d on beat %0d of a %0d-beat burst", req_i.w.last, w_beat, len + 1));
        if (req_i.w.last) begin
          w_done_cycle[w_burst] = cycle;
          w_burst++;
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // write responses once address and data are both in
      while (b_scheduled < aw_count && b_scheduled < w_burst) begin
        automatic burst_s burst = aw_accepted[b_scheduled];
        burst.due = cycle + longint'(latency());
        if (b_pending.size() > 0 && b_pending[$].due > burst.due) burst.due = b_pending[$].due;
        b_pending.push_back(burst);
        b_scheduled++;
      end
      if (rsp_o.b_valid && req_i.b_ready) begin
        void'(b_pending.pop_front());
        aw_accepted.delete(b_done);
        w_done_cycle.delete(b_done);
        b_done++;
      end
      if (!rsp_o.b_valid || req_i.b_ready) begin
        if (b_pending.size() > 0 && b_pending[0].due <= cycle && chance(b_valid_pct)) begin
          rsp_q.b_valid <= 1'b1;
          rsp_q.b.id    <= '0;
          rsp_q.b.resp  <= write_resp(b_pending[0].addr);
        end else begin
          rsp_q.b_valid <= 1'b0;
        end
      end

      rsp_q.ar_ready <= chance(ar_ready_pct);
      rsp_q.aw_ready <= chance(aw_ready_pct);
      rsp_q.w_ready  <= chance(w_ready_pct);
    end
  end

endmodule
