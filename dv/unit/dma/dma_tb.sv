module dma_tb;
  import ppl_pkg::*;
  import dma_tb_pkg::*;

  localparam int unsigned NumReaders = 2;
  localparam int unsigned NumWriters = 2;
  localparam longint unsigned Watchdog = 4_000_000;
  localparam int unsigned ResetCycles = 3;
  localparam real TargetBeatsPerCycle = 0.99;

  // every make() of the sequence below, which the make rule holds the run to
  localparam int unsigned PlannedTransfers = 3195;

  logic rst_n = 1'b1;

  `include "dma_tb_dut.svh"

dma_axi_mem u_mem (
      .clk_i (clk),
      .rst_ni(rst_n),
      .req_i (axi_req),
      .rsp_o (axi_rsp)
  );

  // client traffic
  dma_transfer owner[int];
  dma_transfer made[$];
  dma_transfer rd_pending[NumReaders][$];
  dma_transfer rd_presented[NumReaders];
  dma_transfer rd_inflight[NumReaders][$];
  dma_transfer wr_pending[NumWriters][$];
  dma_transfer wr_presented[NumWriters];
  dma_transfer wr_data_queue[NumWriters][$];
  dma_transfer wr_done_queue[NumWriters][$];
  bit w_presenting[NumWriters];
  dma_transfer aw_order[$];
  dma_transfer ar_order[$];
  dma_transfer w_owner[$];
  dma_transfer current_write;
  int next_id = 0;

  // Every transfer owns two 1 MB windows, so each burst maps back to its transfer. The
  // windows start just below address bit 39 to carry a few transfers across it.
  int next_window = 'h7ffc1;

  // client knobs, percentages per cycle
  int unsigned strided_pct = 0;
  int unsigned request_pct = 100;
  int unsigned rd_ready_pct = 100;
  int unsigned wr_valid_pct = 100;
  int unsigned early_data_pct = 30;
  bit fairness_check = 0;

  // monitors
  bit ar_waiting;
  bit aw_waiting;
  int last_ar_client = -1;
  longint unsigned release_cycle;
  int reads_outstanding = 0;
  int writes_outstanding = 0;
  int peak_reads = 0;
  int peak_writes = 0;

  // covers
  int unsigned cover_error_full = 0;
  int unsigned cover_error_later = 0;
  int unsigned cover_error_same_mid = 0;
  int unsigned cover_error_same_end = 0;
  int unsigned cover_b_error = 0;
  int unsigned cover_early_data = 0;
  int unsigned cover_page_cross = 0;
  int unsigned cover_strides[8];
  int unsigned cover_strided_error = 0;
  int unsigned cover_partial_last = 0;
  int unsigned resets = 0;

  // compares made by the monitors
  int unsigned bursts_compared = 0;
  int unsigned beats_compared = 0;
  int unsigned responses_compared = 0;

  function automatic bit chance(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  function automatic int stride_class(int stride);
    int strides[7] = '{1, 2, 3, 4, 5, 7, 64};
    foreach (strides[k]) if (stride == strides[k]) return k;
    return (stride == 65535) ? 7 : -1;
  endfunction

  function automatic dma_transfer make(bit write, int client, int beats, int offset,
                                       int stride = 1);
    dma_transfer transfer;
    addr_t base = addr_t'(next_window) << WindowShift;
    logic [3:0] tag = 4'($urandom_range(15));
    int windows;
    transfer = new(next_id, write, client, base + addr_t'(offset), beats, stride, tag);
    windows  = int'((longint'(offset) + longint'(transfer.span_bytes()) - 1) >> WindowShift) + 1;
    for (int w = 0; w < windows; w++) owner[next_window+w] = transfer;
    next_window += windows + 1;
    next_id++;
    made.push_back(transfer);
    if (transfer.burst_addr.size() > 1) cover_page_cross++;
    if (stride_class(stride) >= 0) cover_strides[stride_class(stride)]++;
    return transfer;
  endfunction

  function automatic int random_stride();
    int unsigned pick = $urandom_range(99);
    int strides[8] = '{1, 2, 3, 4, 5, 7, 64, 65535};
    if (!chance(strided_pct)) return 1;
    if (pick < 70) return strides[$urandom_range(7)];
    if (pick < 85) return int'($urandom_range(32, 5));
    return int'($urandom_range(65535, 1));
  endfunction

  // wide strides cost a burst per sample and a window per megabyte of span
  function automatic int limit_beats(int beats, int stride);
    int most = (stride <= 4) ? beats : 24;
    if (stride > 4096) most = 2;
    return (beats > most) ? most : beats;
  endfunction

  function automatic int random_offset();
    int unsigned pick = $urandom_range(99);
    if (pick < 30) return int'($urandom_range(4095)) * PageBytes;
    if (pick < 80) return int'($urandom_range(65535)) * BeatBytes;
    return (1 << WindowShift) - int'($urandom_range(40, 1)) * BeatBytes;
  endfunction

  function automatic int random_beats(int max_beats);
    int unsigned pick = $urandom_range(99);
    int beats;
    if (pick < 15) beats = int'($urandom_range(2, 1));
    else if (pick < 50) beats = int'($urandom_range(16, 1));
    else if (pick < 80) beats = int'($urandom_range(64, 17));
    else beats = int'($urandom_range(max_beats, 1));
    return (beats > max_beats) ? max_beats : beats;
  endfunction

  function automatic void queue_read(int client, int beats, int offset, int stride = 1);
    rd_pending[client].push_back(make(0, client, limit_beats(beats, stride), offset, stride));
  endfunction

  function automatic void queue_write(int client, int beats, int offset, int stride = 1);
    wr_pending[client].push_back(make(1, client, limit_beats(beats, stride), offset, stride));
  endfunction

  function automatic bit quiet();
    for (int c = 0; c < NumReaders; c++) begin
      if (rd_pending[c].size() != 0 || rd_presented[c] != null || rd_inflight[c].size() != 0)
        return 0;
    end
    for (int c = 0; c < NumWriters; c++) begin
      if (wr_pending[c].size() != 0 || wr_presented[c] != null || wr_done_queue[c].size() != 0) begin
        return 0;
      end
    end
    return 1;
  endfunction

  function automatic bit in_flight();
    for (int c = 0; c < NumReaders; c++) if (rd_inflight[c].size() != 0) return 1;
    for (int c = 0; c < NumWriters; c++) if (wr_done_queue[c].size() != 0) return 1;
    return 0;
  endfunction

  function automatic bit outputs_low();
    return !axi_req.ar_valid && !axi_req.aw_valid && !axi_req.w_valid && !axi_req.r_ready &&
        !axi_req.b_ready && rd_req_ready == '0 && rd_data_valid == '0 && wr_req_ready == '0 &&
        wr_data_ready == '0 && wr_done_valid == '0;
  endfunction

  // read address monitor
  function automatic void see_ar();
    addr_t addr = axi_req.ar.addr;
    int window = int'(addr >> WindowShift);
    dma_transfer transfer;
    int k;
    if (!owner.exists(window)) begin
      check(0, $sformatf("AR at %h belongs to no transfer", addr));
      return;
    end
    transfer = owner[window];
    k = transfer.bursts_issued;
    check(!transfer.write && transfer.accepted && !transfer.abandoned && !transfer.finished,
          $sformatf("AR at %h for transfer %0d that is not an open read", addr, transfer.id));
    check(!transfer.r_error_seen || cycle <= transfer.r_error_cycle + 2, $sformatf(
          "AR at %h of transfer %0d presented %0d cycles after its R error",
          addr,
          transfer.id,
          cycle - transfer.r_error_cycle
          ));
    if (k >= transfer.burst_addr.size()) begin
      check(0, $sformatf("AR at %h beyond the end of transfer %0d", addr, transfer.id));
      return;
    end
    check(addr == transfer.burst_addr[k] && int'(axi_req.ar.len) + 1 == transfer.burst_beats[k],
          $sformatf(
          "transfer %0d burst %0d is %h len %0d, expected %h len %0d",
          transfer.id,
          k,
          addr,
          axi_req.ar.len,
          transfer.burst_addr[k],
          transfer.burst_beats[k] - 1
          ));
    bursts_compared++;
    transfer.bursts_issued++;
    transfer.beats_issued += int'(axi_req.ar.len) + 1;
    transfer.advance_covered();

    // round robin at burst granularity
    if (fairness_check && last_ar_client == transfer.client) begin
      int other = 1 - transfer.client;
      dma_transfer waiting = (rd_inflight[other].size() != 0) ? rd_inflight[other][$] : null;
      if (waiting != null && waiting.accept_cycle + 2 < cycle &&
          waiting.bursts_issued < waiting.burst_addr.size()) begin
        check(0, $sformatf("client %0d issued twice while client %0d waited", transfer.client, other
              ));
      end
    end
    last_ar_client = transfer.client;
  endfunction

  // write address monitor
  function automatic void see_aw();
    addr_t addr = axi_req.aw.addr;
    int window = int'(addr >> WindowShift);
    dma_transfer transfer;
    int k;
    if (!owner.exists(window)) begin
      check(0, $sformatf("AW at %h belongs to no transfer", addr));
      aw_order.push_back(null);
      return;
    end
    transfer = owner[window];
    k = transfer.bursts_issued;
    aw_order.push_back(transfer);
    for (int i = 0; i <= int'(axi_req.aw.len); i++) w_owner.push_back(transfer);
    check(transfer.write && transfer.accepted && !transfer.abandoned && transfer == current_write,
          $sformatf("AW at %h for transfer %0d that is not the open write", addr, transfer.id));
    if (k >= transfer.burst_addr.size()) begin
      check(0, $sformatf("AW at %h beyond the end of transfer %0d", addr, transfer.id));
      return;
    end
    check(addr == transfer.burst_addr[k] && int'(axi_req.aw.len) + 1 == transfer.burst_beats[k],
          $sformatf(
          "transfer %0d burst %0d is %h len %0d, expected %h len %0d",
          transfer.id,
          k,
          addr,
          axi_req.aw.len,
          transfer.burst_addr[k],
          transfer.burst_beats[k] - 1
          ));
    bursts_compared++;
    transfer.bursts_issued++;
  endfunction

  function automatic void classify_error(dma_transfer transfer);
    int error_burst = transfer.burst_of(transfer.r_error_beat);
    int final_burst = transfer.burst_of(transfer.beats_issued - 1);
    if (transfer.stride != 1) cover_strided_error++;
    if (transfer.covered == transfer.samples) cover_error_full++;
    else if (final_burst > error_burst) cover_error_later++;
    else if (transfer.beats_issued - 1 == transfer.r_error_beat) cover_error_same_end++;
    else cover_error_same_mid++;
  endfunction

  // R monitor, which ties every bus beat to its transfer through the AR order
  function automatic void see_r();
    dma_transfer transfer;
    if (ar_order.size() == 0) begin
      check(0, "R beat with no AR before it");
      return;
    end
    transfer = ar_order[0];
    if (transfer != null) begin
      if (axi_rsp.r.resp[1] && !transfer.r_error_seen) begin
        transfer.r_error_seen  = 1;
        transfer.r_error_cycle = cycle;
        transfer.r_error_beat  = transfer.r_beats_seen;
      end
      transfer.r_beats_seen++;
    end
    if (axi_rsp.r.last) begin
      void'(ar_order.pop_front());
      reads_outstanding--;
    end
  endfunction

  // read data checker
  function automatic void see_read_beat(int c);
    dma_transfer transfer;
    int i;
    int missing = 0;
    bit error = 0;
    if (rd_inflight[c].size() == 0) begin
      check(0, $sformatf("read beat for client %0d with no transfer open", c));
      return;
    end
    transfer = rd_inflight[c][0];
    i = transfer.delivered;
    if (i == 0) transfer.first_data_cycle = cycle;
    else if (int'(cycle - transfer.last_data_cycle) > transfer.worst_gap) begin
      transfer.worst_gap = int'(cycle - transfer.last_data_cycle);
    end
    transfer.last_data_cycle = cycle;
    check(i < transfer.beats, $sformatf("transfer %0d beat %0d beyond its end", transfer.id, i));
    check(rd_data.tag == transfer.tag, $sformatf(
          "transfer %0d tag %0d, expected %0d", transfer.id, rd_data.tag, transfer.tag));

    // every sample whose bus beat was read, with the errors of those beats
    for (int j = 0; j < 4; j++) begin
      int n = 4 * i + j;
      if (n < transfer.covered) begin
        addr_t beat = transfer.bus_addr[transfer.sample_beat[n]];
        logic [31:0] expected = memory_word(beat) [32*transfer.sample_lane[n]+:32];
        error |= read_resp(beat) [1];
        check(rd_data.data[32*j+:32] == expected, $sformatf(
              "transfer %0d (stride %0d) sample %0d is %h, expected %h",
              transfer.id,
              transfer.stride,
              n,
              rd_data.data[32*j+:32],
              expected
              ));
      end else begin
        missing++;
      end
    end
    check(rd_data.error == error, $sformatf(
          "transfer %0d beat %0d error %0d, expected %0d", transfer.id, i, rd_data.error, error));
    if (error) transfer.error_seen = 1;
    if (missing != 0) begin
      check(rd_data.last && transfer.error_seen, $sformatf(
            "transfer %0d beat %0d lacks %0d samples but is not a last beat after an error",
            transfer.id,
            i,
            missing
            ));
      cover_partial_last++;
    end

    transfer.delivered++;
    beats_compared++;
    if (rd_data.last) begin
      check(transfer.covered == transfer.samples || transfer.error_seen, $sformatf(
            "transfer %0d ended after %0d of %0d beats without error",
            transfer.id,
            transfer.delivered,
            transfer.beats
            ));
      check(transfer.delivered == (transfer.covered + 3) / 4, $sformatf(
            "transfer %0d ended after %0d beats, but its %0d bus beats carry %0d samples",
            transfer.id,
            transfer.delivered,
            transfer.beats_issued,
            transfer.covered
            ));
      if (transfer.error_seen) classify_error(transfer);
      transfer.finished = 1;
      void'(rd_inflight[c].pop_front());
    end else begin
      check(transfer.delivered < transfer.beats, $sformatf(
            "transfer %0d beat %0d is its final beat but not flagged last", transfer.id, i));
    end
  endfunction

  // W monitor, strobes on exactly the transfer's samples
  function automatic void see_w();
    dma_transfer transfer;
    int k;
    strb_t expected = '0;
    if (w_owner.size() == 0) begin
      check(0, "W beat with no AW before it");
      return;
    end
    transfer = w_owner.pop_front();
    if (transfer == null) return;
    k = transfer.w_bus_sent;
    transfer.w_bus_sent++;
    if (k >= transfer.bus_addr.size()) return;
    for (int lane = 0; lane < 4; lane++) begin
      int n = transfer.sample_at(k, lane);
      if (n >= 0) begin
        expected[4*lane+:4] = transfer.sample_strb(n);
        check(axi_req.w.data[32*lane+:32] == transfer.sample_data(n), $sformatf(
              "transfer %0d (stride %0d) W beat %0d lane %0d carries %h, expected sample %0d %h",
              transfer.id,
              transfer.stride,
              k,
              lane,
              axi_req.w.data[32*lane+:32],
              n,
              transfer.sample_data(
                  n
              )
              ));
      end
    end
    check(axi_req.w.strb == expected, $sformatf(
          "transfer %0d (stride %0d) W beat %0d strobes %h, expected %h",
          transfer.id,
          transfer.stride,
          k,
          axi_req.w.strb,
          expected
          ));
    check(axi_req.w.strb != '0, $sformatf(
          "transfer %0d W beat %0d has no strobe set", transfer.id, k));
    beats_compared++;
  endfunction

  function automatic void see_done(int c);
    dma_transfer transfer;
    int mismatches = 0;
    if (wr_done_queue[c].size() == 0) begin
      check(0, $sformatf("write done for client %0d with no transfer open", c));
      return;
    end
    transfer = wr_done_queue[c].pop_front();
    check(transfer.w_sent == transfer.beats, $sformatf(
          "transfer %0d done after %0d of %0d W beats", transfer.id, transfer.w_sent, transfer.beats
          ));
    check(transfer.b_seen == transfer.burst_addr.size(), $sformatf(
          "transfer %0d done after %0d of %0d B",
          transfer.id,
          transfer.b_seen,
          transfer.burst_addr.size()
          ));
    check(wr_done.tag == transfer.tag, $sformatf(
          "transfer %0d done tag %0d, expected %0d", transfer.id, wr_done.tag, transfer.tag));
    check(wr_done.error == transfer.expected_b_error(), $sformatf(
          "transfer %0d done error %0d, expected %0d",
          transfer.id,
          wr_done.error,
          transfer.expected_b_error()
          ));
    if (wr_done.error) cover_b_error++;
    transfer.done_cycle = cycle;
    check(transfer.w_bus_sent == transfer.bus_addr.size(), $sformatf(
          "transfer %0d wrote %0d of %0d bus beats",
          transfer.id,
          transfer.w_bus_sent,
          transfer.bus_addr.size()
          ));
    foreach (transfer.bus_addr[k]) begin
      addr_t addr = transfer.bus_addr[k];
      data_t expected = pattern(addr);
      for (int lane = 0; lane < 4; lane++) begin
        int n = transfer.sample_at(k, lane);
        if (n >= 0) begin
          expected = merge(
              expected,
              data_t'(transfer.sample_data(
                  n
              )) << (32 * lane),
              strb_t'(transfer.sample_strb(
                  n)) << (4 * lane)
          );
        end
      end
      if (memory_word(addr) != expected) mismatches++;
    end
    check(mismatches == 0, $sformatf(
          "transfer %0d has %0d wrong words in memory", transfer.id, mismatches));
    responses_compared++;
    transfer.finished = 1;
  endfunction

  // Accepted transfers are dropped at reset. Requests and early write data that were only
  // presented stay on the ports through reset and are taken after it.
  function automatic void forget();
    for (int c = 0; c < NumReaders; c++) begin
      foreach (rd_inflight[c][i]) rd_inflight[c][i].abandoned = 1;
      rd_inflight[c].delete();
    end
    for (int c = 0; c < NumWriters; c++) begin
      dma_transfer kept[$];
      foreach (wr_done_queue[c][i]) wr_done_queue[c][i].abandoned = 1;
      wr_done_queue[c].delete();
      if (w_presenting[c] && wr_data_queue[c][0].accepted) w_presenting[c] = 0;
      foreach (wr_data_queue[c][i]) begin
        if (!wr_data_queue[c][i].accepted) begin
          check(wr_data_queue[c][i].w_sent == 0, "W beat taken before its request");
          kept.push_back(wr_data_queue[c][i]);
        end
      end
      wr_data_queue[c] = kept;
    end
    aw_order.delete();
    ar_order.delete();
    w_owner.delete();
    reads_outstanding = 0;
    writes_outstanding = 0;
    current_write = null;
    ar_waiting = 0;
    aw_waiting = 0;
    last_ar_client = -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      forget();
      rd_data_ready <= '1;
      for (int c = 0; c < NumWriters; c++) begin
        if (!w_presenting[c]) wr_data_valid[c] <= 1'b0;
      end
    end else begin
      cycle++;

      // idle and one-hot outputs
      if (in_flight()) check(!idle, "idle_o high with a transfer open");
      if (rd_data_valid != '0) check($onehot(rd_data_valid), "rd_data_valid_o not one-hot");
      if (wr_done_valid != '0) check($onehot(wr_done_valid), "wr_done_valid_o not one-hot");
      if (wr_req_ready != '0) check($onehot(wr_req_ready), "wr_req_ready_o not one-hot");

      // address channels
      if (axi_rsp.r_valid && axi_req.r_ready) see_r();
      if (axi_req.ar_valid && !ar_waiting) see_ar();
      ar_waiting = axi_req.ar_valid && !axi_rsp.ar_ready;
      if (axi_req.aw_valid && !aw_waiting) see_aw();
      aw_waiting = axi_req.aw_valid && !axi_rsp.aw_ready;
      if (axi_req.w_valid && axi_rsp.w_ready) see_w();

      // outstanding bursts from address acceptance to the last R beat or to B
      if (axi_req.ar_valid && axi_rsp.ar_ready) begin
        automatic int window = int'(axi_req.ar.addr >> WindowShift);
        ar_order.push_back(owner.exists(window) ? owner[window] : null);
        reads_outstanding++;
        if (reads_outstanding > peak_reads) peak_reads = reads_outstanding;
      end
      if (axi_req.aw_valid && axi_rsp.aw_ready) begin
        writes_outstanding++;
        if (writes_outstanding > peak_writes) peak_writes = writes_outstanding;
      end
      if (axi_rsp.b_valid && axi_req.b_ready) writes_outstanding--;

      // read data
      for (int c = 0; c < NumReaders; c++) begin
        if (rd_data_valid[c] && rd_data_ready[c]) see_read_beat(c);
      end

      // write data
      for (int c = 0; c < NumWriters; c++) begin
        if (wr_data_ready[c]) begin
          check(current_write != null && current_write.client == c, $sformatf(
                "wr_data_ready_o[%0d] high for a client not being served", c));
        end
        if (wr_data_valid[c] && wr_data_ready[c]) begin
          automatic dma_transfer transfer = wr_data_queue[c][0];
          check(transfer.accepted && transfer == current_write, $sformatf(
                "W beat of client %0d taken for a transfer not being served", c));
          if (transfer.w_sent == 0) transfer.first_data_cycle = cycle;
          else if (int'(cycle - transfer.last_data_cycle) > transfer.worst_gap) begin
            transfer.worst_gap = int'(cycle - transfer.last_data_cycle);
          end
          transfer.last_data_cycle = cycle;
          transfer.w_sent++;
          if (transfer.w_sent == transfer.beats) begin
            transfer.w_last_cycle = cycle;
            void'(wr_data_queue[c].pop_front());
          end
        end
      end

      // write responses and completions
      if (axi_rsp.b_valid && axi_req.b_ready) begin
        if (aw_order.size() == 0) begin
          check(0, "B with no AW before it");
        end else begin
          automatic dma_transfer transfer = aw_order.pop_front();
          if (transfer != null) begin
            transfer.b_seen++;
            transfer.b_error |= axi_rsp.b.resp[1];
          end
        end
      end
      for (int c = 0; c < NumWriters; c++) begin
        if (wr_done_valid[c]) see_done(c);
      end

      // requests
      for (int c = 0; c < NumReaders; c++) begin
        if (rd_req_valid[c] && rd_req_ready[c]) begin
          automatic dma_transfer transfer = rd_presented[c];
          transfer.accepted = 1;
          transfer.accept_cycle = cycle;
          rd_inflight[c].push_back(transfer);
          rd_presented[c] = null;
        end
      end
      for (int c = 0; c < NumWriters; c++) begin
        if (wr_req_valid[c] && wr_req_ready[c]) begin
          automatic dma_transfer transfer = wr_presented[c];
          if (current_write != null) begin
            check(current_write.w_sent == current_write.beats && current_write.w_last_cycle < cycle,
                  $sformatf(
                  "write transfer %0d accepted before transfer %0d sent its data",
                  transfer.id,
                  current_write.id
                  ));
          end
          if (fairness_check && current_write != null && current_write.client == c &&
              wr_presented[1-c] != null) begin
            check(wr_presented[1-c].present_cycle >= current_write.accept_cycle, $sformatf(
                  "write client %0d served twice while client %0d waited", c, 1 - c));
          end
          current_write = transfer;
          transfer.accepted = 1;
          transfer.accept_cycle = cycle;
          wr_done_queue[c].push_back(transfer);
          if (!transfer.early_data) wr_data_queue[c].push_back(transfer);
          wr_presented[c] = null;
        end
      end

      // read clients
      for (int c = 0; c < NumReaders; c++) begin
        if (rd_presented[c] == null) begin
          if (rd_pending[c].size() != 0 && chance(request_pct)) begin
            automatic dma_transfer transfer = rd_pending[c].pop_front();
            transfer.present_cycle = cycle;
            rd_presented[c] = transfer;
            rd_req_valid[c] <= 1'b1;
            rd_req[c] <= '{
                addr: transfer.addr,
                beats: DmaBeatsWidth'(transfer.beats),
                stride: StrideWidth'(transfer.stride),
                tag: DmaTagWidth'(transfer.tag)
            };
          end else begin
            rd_req_valid[c] <= 1'b0;
          end
        end
        rd_data_ready[c] <= chance(rd_ready_pct);
      end

      // write clients
      for (int c = 0; c < NumWriters; c++) begin
        if (wr_presented[c] == null) begin
          if (wr_pending[c].size() != 0 && chance(request_pct)) begin
            automatic dma_transfer transfer = wr_pending[c].pop_front();
            transfer.present_cycle = cycle;
            transfer.early_data = chance(early_data_pct);
            if (transfer.early_data) begin
              wr_data_queue[c].push_back(transfer);
              cover_early_data++;
            end
            wr_presented[c] = transfer;
            wr_req_valid[c] <= 1'b1;
            wr_req[c] <= '{
                addr: transfer.addr,
                beats: DmaBeatsWidth'(transfer.beats),
                stride: StrideWidth'(transfer.stride),
                tag: DmaTagWidth'(transfer.tag)
            };
          end else begin
            wr_req_valid[c] <= 1'b0;
          end
        end
        if (!w_presenting[c] || wr_data_ready[c]) begin
          if (wr_data_queue[c].size() != 0 && chance(wr_valid_pct)) begin
            automatic dma_transfer transfer = wr_data_queue[c][0];
            w_presenting[c] = 1;
            wr_data_valid[c] <= 1'b1;
            wr_data[c] <= '{
                data: transfer.wdata[transfer.w_sent],
                strb: transfer.wstrb[transfer.w_sent],
                last: (transfer.w_sent + 1 == transfer.beats)
            };
          end else begin
            w_presenting[c] = 0;
            wr_data_valid[c] <= 1'b0;
          end
        end
      end

      if (cycle == release_cycle + 2) begin
        check(rd_req_ready == '1, "read contexts not ready one cycle after reset");
      end
      if (cycle > Watchdog) begin
        $display("watchdog: no end after %0d cycles", cycle);
        check(0, "watchdog");
        report();
      end
    end
  end

  always @(posedge clk) begin
    if (!rst_n) check(outputs_low(), "valid or ready output high in reset");
  end

  task automatic pulse_reset();
    repeat ($urandom_range(9, 1)) #1;
    rst_n = 1'b0;
    resets++;
    #1;
    check(outputs_low(), "valid or ready output high right after reset assertion");
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  task automatic wait_quiet(string name, int unsigned limit);
    int unsigned waited = 0;
    while (!quiet() && waited < limit) begin
      @(posedge clk);
      waited++;
    end
    check(quiet(), $sformatf("%s: traffic still open after %0d cycles", name, limit));
    repeat (4) @(posedge clk);
    check(idle, $sformatf("%s: idle_o low with nothing open", name));
    check(
        u_mem.read_bursts.size() == 0 && u_mem.b_pending.size() == 0 &&
          u_mem.aw_count == u_mem.b_done,
        $sformatf("%s: bursts left in the memory model", name));
  endtask

  task automatic set_memory(int unsigned ready, int unsigned response, int unsigned low,
                            int unsigned high);
    ar_ready_pct = ready;
    aw_ready_pct = ready;
    w_ready_pct  = ready;
    r_valid_pct  = response;
    b_valid_pct  = response;
    latency_min  = low;
    latency_max  = high;
  endtask

  task automatic run_random(string name, int transfers, int max_beats, int unsigned resets_wanted);
    longint unsigned start = cycle;
    for (int n = 0; n < transfers; n++) begin
      for (int c = 0; c < NumReaders; c++) begin
        queue_read(c, random_beats(max_beats), random_offset(), random_stride());
      end
      for (int c = 0; c < NumWriters; c++) begin
        queue_write(c, random_beats(max_beats), random_offset(), random_stride());
      end
    end
    for (int r = 0; r < resets_wanted; r++) begin
      repeat ($urandom_range(3000, 300)) @(posedge clk);
      pulse_reset();
    end
    wait_quiet(name, 400_000);
    $display("%s: %0d transfers per client, %0d cycles", name, transfers, cycle - start);
  endtask

  task automatic directed_shapes();
    int offsets[8] = '{0, 0, 0, 240, 240, 128, 16, 0};
    int lengths[8] = '{1, 16, 17, 1, 2, 16, 255, 4096};
    set_memory(100, 100, 3, 3);
    for (int k = 0; k < 8; k++) begin
      for (int c = 0; c < NumReaders; c++) queue_read(c, lengths[k], offsets[k]);
      for (int c = 0; c < NumWriters; c++) queue_write(c, lengths[k], offsets[k]);
    end
    wait_quiet("shapes", 100_000);
  endtask

  task automatic directed_round_robin();
    fairness_check = 1;
    set_memory(50, 100, 5, 20);
    queue_read(0, 256, 0);
    queue_read(1, 256, 0);
    queue_write(0, 64, 0);
    queue_write(1, 64, 0);
    queue_write(0, 64, 0);
    queue_write(1, 64, 0);
    wait_quiet("round robin", 100_000);
    fairness_check = 0;
  endtask

  // Client 0 goes first on a single beat so that the arbiter then prefers client 1. Its
  // dma_transfer wins the first burst, client 0's first AR is stalled on the bus, and so the
  // error arrives while no newer burst of the failing dma_transfer exists.
  task automatic newest_burst_error(int error_beat);
    dma_transfer setup;
    dma_transfer failing;
    dma_transfer other;
    set_memory(100, 100, 20, 20);
    setup = make(0, 0, 1, 0);
    rd_pending[0].push_back(setup);
    wait_quiet("newest burst setup", 1_000);
    failing = make(0, 1, 32, 0);
    other = make(0, 0, 32, 0);
    forced_r_error[failing.addr+addr_t'(error_beat*BeatBytes)] = 1;
    @(negedge clk);
    ar_stall_addr = other.addr;
    ar_stall = 1;
    rd_pending[1].push_back(failing);
    rd_pending[0].push_back(other);
    while (!failing.finished && cycle < Watchdog) @(posedge clk);

    // the stall feeds AR ready directly, so it changes away from the clock edge
    @(negedge clk);
    ar_stall = 0;
    wait_quiet("newest burst error", 1_000);
    check(failing.delivered == 16, $sformatf(
          "error on beat %0d of the only burst delivered %0d beats", error_beat, failing.delivered
          ));
  endtask

  task automatic directed_errors();
    dma_transfer transfer;
    set_memory(100, 100, 100, 100);

    // error in the first burst, every burst already issued
    transfer = make(0, 1, 64, 0);
    forced_r_error[transfer.addr+2*BeatBytes] = 1;
    rd_pending[1].push_back(transfer);
    wait_quiet("error, all issued", 10_000);
    check(transfer.delivered == 64, $sformatf(
          "all-issued error delivered %0d of 64", transfer.delivered));

    // error with eight bursts outstanding
    transfer = make(0, 1, 1024, 0);
    forced_r_error[transfer.addr+20*BeatBytes] = 1;
    rd_pending[1].push_back(transfer);
    wait_quiet("error, cut short", 10_000);
    check(transfer.delivered >= 32 && transfer.delivered < 1024 && transfer.delivered % 16 == 0,
          $sformatf("cut-short error delivered %0d of 1024", transfer.delivered));
    $display("error on beat 20 of 1024 at 100-cycle latency: %0d beats delivered",
             transfer.delivered);

    // The error beat opens burst 2 in the cycle after burst 1 frees its slot. Burst 9 takes
    // that slot in the cycle it is freed and burst 10 must not be issued, so bursts 0 to 9
    // are delivered.
    transfer = make(0, 1, 1024, 0);
    forced_r_error[transfer.addr+32*BeatBytes] = 1;
    rd_pending[1].push_back(transfer);
    wait_quiet("error, burst start", 10_000);
    check(transfer.delivered == 160, $sformatf(
          "burst-start error delivered %0d of 1024, expected 160", transfer.delivered));

    // The error beat ends burst 1 and frees its slot, which burst 9 must not take.
    transfer = make(0, 1, 1024, 0);
    forced_r_error[transfer.addr+31*BeatBytes] = 1;
    rd_pending[1].push_back(transfer);
    wait_quiet("error, burst end", 10_000);
    check(transfer.delivered == 144, $sformatf(
          "burst-end error delivered %0d of 1024, expected 144", transfer.delivered));

    // error on the final beat of the dma_transfer
    transfer = make(0, 0, 32, 0);
    forced_r_error[transfer.addr+31*BeatBytes] = 1;
    rd_pending[0].push_back(transfer);
    wait_quiet("error, final beat", 10_000);
    check(transfer.delivered == 32, $sformatf(
          "final-beat error delivered %0d of 32", transfer.delivered));

    // error in the only issued burst, while another client's AR waits on the bus
    newest_burst_error(15);
    newest_burst_error(5);

    // B error on the middle burst, then a clean dma_transfer from the same client
    transfer = make(1, 0, 48, 0);
    forced_b_error[transfer.addr+addr_t'(PageBytes)] = 1;
    wr_pending[0].push_back(transfer);
    queue_write(0, 48, 0);
    wait_quiet("B error", 10_000);
  endtask

  task automatic measure(string name, dma_transfer transfer, longint unsigned done_cycle,
                         real target);
    real sustained = real'(transfer.beats) / real'(transfer.last_data_cycle - transfer.first_data_cycle + 1);
    $display("%-30s %5d beats, %6d cycles, %.4f beats/cycle, worst gap %3d, request to %s %6d",
             name, transfer.beats, transfer.last_data_cycle - transfer.first_data_cycle + 1,
             sustained, transfer.worst_gap, transfer.write ? "done" : "last",
             done_cycle - transfer.accept_cycle);
    check(sustained >= target, $sformatf("%s: %.4f beats/cycle, below %.4f", name, sustained, target
          ));
  endtask

  task automatic throughput();
    dma_transfer read_alone;
    dma_transfer write_alone;
    dma_transfer read_both;
    dma_transfer write_both;
    set_memory(100, 100, 100, 100);
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    request_pct = 100;
    early_data_pct = 0;

    read_alone = make(0, 1, 4096, 0);
    rd_pending[1].push_back(read_alone);
    wait_quiet("throughput read", 20_000);
    measure("read, 100-cycle latency", read_alone, read_alone.last_data_cycle, TargetBeatsPerCycle);

    write_alone = make(1, 0, 4096, 0);
    wr_pending[0].push_back(write_alone);
    wait_quiet("throughput write", 20_000);
    measure("write, 100-cycle latency", write_alone, write_alone.done_cycle, TargetBeatsPerCycle);

    read_both  = make(0, 1, 4096, 0);
    write_both = make(1, 0, 4096, 0);
    rd_pending[1].push_back(read_both);
    wr_pending[0].push_back(write_both);
    wait_quiet("throughput both", 20_000);
    measure("read beside write", read_both, read_both.last_data_cycle, TargetBeatsPerCycle);
    measure("write beside read", write_both, write_both.done_cycle, TargetBeatsPerCycle);
  endtask

  // Up to stride 4 the bus carries the span at one beat a cycle, so a client beat takes
  // stride cycles. Wider strides read one sample per burst, eight bursts per round trip of
  // the latency plus the AR, R and B registers on both sides.
  function automatic real stride_target(int stride, int latency);
    if (stride <= 4) return TargetBeatsPerCycle / real'(stride);
    return 2.0 / real'(latency + 8);
  endfunction

  task automatic strided_throughput(int latency);
    int strides[6] = '{1, 2, 3, 4, 5, 64};
    set_memory(100, 100, latency, latency);
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    request_pct = 100;
    early_data_pct = 0;
    r_error_permille = 0;
    b_error_permille = 0;
    foreach (strides[k]) begin
      int beats = (strides[k] <= 4) ? 1024 : 64;
      dma_transfer read = make(0, 0, beats, 0, strides[k]);
      dma_transfer write = make(1, 1, beats, 0, strides[k]);
      peak_reads  = 0;
      peak_writes = 0;
      rd_pending[0].push_back(read);
      wait_quiet("strided read throughput", 100_000);
      measure($sformatf("read, stride %0d, latency %0d", strides[k], latency), read,
              read.last_data_cycle, stride_target(strides[k], latency));
      wr_pending[1].push_back(write);
      wait_quiet("strided write throughput", 100_000);
      measure($sformatf("write, stride %0d, latency %0d", strides[k], latency), write,
              write.done_cycle, stride_target(strides[k], latency));
      if (strides[k] > 4 && latency >= 20) begin
        check(peak_reads == MaxOutstanding && peak_writes == MaxOutstanding, $sformatf(
              "stride %0d reached %0d reads and %0d writes outstanding, expected %0d",
              strides[k],
              peak_reads,
              peak_writes,
              MaxOutstanding
              ));
      end
    end
  endtask

  // every listed stride at beat counts and offsets that end mid-page and cross windows
  task automatic directed_strides();
    int strides[8] = '{1, 2, 3, 4, 5, 7, 64, 65535};
    int lengths[4] = '{1, 2, 5, 37};
    int offsets[3] = '{0, 240, (1 << WindowShift) - 32};
    set_memory(60, 80, 0, 30);
    rd_ready_pct = 70;
    wr_valid_pct = 70;
    request_pct  = 80;
    foreach (strides[k]) begin
      foreach (lengths[m]) begin
        int offset = offsets[$urandom_range(2)];
        queue_read(m % 2, lengths[m], offset, strides[k]);
        queue_write(m % 2, lengths[m], offset, strides[k]);
      end
    end
    wait_quiet("strides", 200_000);
  endtask

  task automatic strided_error(int stride, int beats, int error_sample, bit expect_cut);
    dma_transfer transfer = make(0, 1, beats, 0, stride);
    int bus_beat = transfer.sample_beat[error_sample];
    forced_r_error[transfer.bus_addr[bus_beat]] = 1;
    rd_pending[1].push_back(transfer);
    wait_quiet($sformatf("stride %0d error", stride), 50_000);
    check(transfer.r_error_seen && transfer.error_seen, $sformatf(
          "stride %0d: forced error on bus beat %0d not seen (%0d %0d)",
          stride,
          bus_beat,
          transfer.r_error_seen,
          transfer.error_seen
          ));
    if (expect_cut) begin
      check(transfer.delivered < beats, $sformatf(
            "stride %0d: error on sample %0d delivered all %0d beats", stride, error_sample, beats
            ));
    end
    $display("stride %0d, error on sample %0d of %0d: %0d bus beats read, %0d client beats",
             stride, error_sample, 4 * beats, transfer.beats_issued, transfer.delivered);
  endtask

  task automatic directed_strided_errors();
    set_memory(100, 100, 100, 100);
    rd_ready_pct = 100;
    strided_error(2, 256, 9, 1);
    strided_error(3, 256, 41, 1);
    strided_error(4, 128, 2, 1);
    strided_error(5, 64, 10, 1);
    strided_error(64, 64, 13, 1);
    strided_error(65535, 2, 3, 0);
    strided_error(3, 8, 31, 0);
    set_memory(40, 60, 0, 10);
    rd_ready_pct = 50;
    strided_error(3, 64, 50, 0);
    strided_error(7, 32, 6, 0);
  endtask

  // descriptor fetches and completion records keep their stride-1 shapes
  task automatic directed_queue_shapes();
    dma_transfer fetch;
    dma_transfer tail;
    dma_transfer record;
    set_memory(100, 100, 3, 3);
    rd_ready_pct = 100;
    wr_valid_pct = 100;
    fetch = make(0, 0, 16, 0);
    tail = make(0, 0, 2, 224);
    record = make(1, 1, 1, 48);
    record.wstrb[0] = '1;
    rd_pending[0].push_back(fetch);
    rd_pending[0].push_back(tail);
    wr_pending[1].push_back(record);
    wait_quiet("queue shapes", 1_000);
    check(
        fetch.bursts_issued == 1 && fetch.delivered == 16 && tail.bursts_issued == 1 &&
            tail.delivered == 2 && record.bursts_issued == 1 && record.b_seen == 1,
        "descriptor fetch or record not a single burst");
  endtask

  // Each transfer checked to its end plans its whole shape. A read cut short by an error plans
  // the bursts up to its error beat and the client beats that carry their samples.
  function automatic void report_counts();
    int unsigned closed = 0;
    int unsigned bursts = 0;
    int unsigned beats = 0;
    int unsigned responses = 0;
    foreach (made[t]) begin
      dma_transfer transfer = made[t];
      if (transfer.finished || transfer.abandoned) closed++;
      if (!transfer.finished || transfer.abandoned) continue;
      if (transfer.write) begin
        bursts += transfer.burst_addr.size();
        beats += transfer.bus_addr.size();
        responses++;
      end else if (transfer.r_error_seen) begin
        int samples = 0;
        while (samples < transfer.samples &&
               transfer.sample_beat[samples] <= transfer.r_error_beat) begin
          samples++;
        end
        bursts += transfer.burst_of(transfer.r_error_beat) + 1;
        beats += (samples + 3) / 4;
      end else begin
        bursts += transfer.burst_addr.size();
        beats += transfer.beats;
      end
    end
    $display(
        "dma: %0d transfers closed (%0d planned), %0d bursts compared (%0d planned), %0d beats compared (%0d planned), %0d responses compared (%0d planned)",
        closed, PlannedTransfers, bursts_compared, bursts, beats_compared, beats,
        responses_compared, responses);
  endfunction

  function automatic void report();
    report_counts();
    $display("covers: page crossings %0d, early write data %0d, B errors %0d, resets %0d",
             cover_page_cross, cover_early_data, cover_b_error, resets);
    $display("read errors: all issued %0d, later burst %0d, same burst %0d, on final beat %0d",
             cover_error_full, cover_error_later, cover_error_same_mid, cover_error_same_end);
    $display("strides 1, 2, 3, 4, 5, 7, 64, 65535: %p, strided read errors %0d, partial last %0d",
             cover_strides, cover_strided_error, cover_partial_last);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  endfunction

  initial begin
    rd_req_valid = '0;
    rd_req = '0;
    rd_data_ready = '0;
    wr_req_valid = '0;
    wr_req = '0;
    wr_data_valid = '0;
    wr_data = '0;
    release_cycle = 0;

    // start from whatever the registers hold and reset them with a real edge
    #1;
    rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    #1;
    rst_n = 1'b1;

    directed_shapes();
    directed_queue_shapes();
    directed_round_robin();
    directed_errors();
    directed_strides();
    directed_strided_errors();

    strided_pct = 40;

    // random traffic, all four clients
    rd_ready_pct = 70;
    wr_valid_pct = 70;
    request_pct = 30;
    r_error_permille = 4;
    b_error_permille = 20;
    set_memory(70, 80, 0, 20);
    run_random("mixed", 150, 300, 0);

    set_memory(100, 100, 100, 100);
    rd_ready_pct = 95;
    wr_valid_pct = 95;
    request_pct = 100;
    r_error_permille = 2;
    run_random("100-cycle latency", 60, 600, 0);

    set_memory(20, 100, 0, 3);
    rd_ready_pct = 50;
    r_error_permille = 30;
    run_random("slow AR, many errors", 120, 64, 0);

    set_memory(5, 100, 0, 0);
    rd_ready_pct = 100;
    r_error_permille = 40;
    run_random("stalled AR", 120, 48, 0);

    set_memory(30, 40, 0, 120);
    rd_ready_pct = 20;
    wr_valid_pct = 40;
    request_pct = 50;
    r_error_permille = 5;
    run_random("backpressure", 80, 200, 0);

    set_memory(70, 80, 0, 100);
    rd_ready_pct = 70;
    wr_valid_pct = 70;
    request_pct  = 60;
    run_random("resets", 150, 200, 5);

    strided_pct = 0;
    r_error_permille = 0;
    b_error_permille = 0;
    fairness_check = 1;
    set_memory(60, 90, 0, 40);
    run_random("fairness", 80, 100, 0);
    fairness_check = 0;

    throughput();
    strided_throughput(100);
    strided_throughput(3);

    check(cover_error_full > 0, "no read error after the full transfer was issued");
    check(cover_error_later > 0, "no read error with later bursts outstanding");
    check(cover_error_same_mid > 0, "no read error ending its own burst early");
    check(cover_error_same_end > 0, "no read error on the final beat of the newest burst");
    check(cover_b_error > 0 && cover_early_data > 0 && resets > 0,
          "write error, early data or reset not covered");
    check(cover_strided_error > 0 && cover_partial_last > 0,
          "no strided read error or no partial last beat");
    foreach (cover_strides[k]) begin
      check(cover_strides[k] > 0, $sformatf("stride class %0d not covered", k));
    end
    check(made.size() == PlannedTransfers, $sformatf(
          "the sequence made %0d transfers, planned %0d", made.size(), PlannedTransfers));
    report();
  end

endmodule

