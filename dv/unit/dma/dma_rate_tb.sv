module dma_rate_tb;
  import ppl_pkg::*;
  import dma_tb_pkg::*;

  localparam int unsigned NumReaders = 2;
  localparam int unsigned NumWriters = 2;
  localparam int unsigned Outstanding = 8;
  localparam int unsigned ReadClient = 1;
  localparam int unsigned WriteClient = 0;
  localparam int unsigned Beats = 64;
  localparam int unsigned Samples = 4 * Beats;
  localparam longint unsigned Watchdog = 100_000;

  logic rst_n = 1'b0;

  `include "dma_tb_dut.svh"

  always @(posedge clk) cycle <= cycle + 1;

  // Memory of fixed response time with every ready high. A burst's R beats start L cycles
  // after its AR handshake, and its B comes L cycles after the W handshake of its last beat.
  int unsigned latency;
  longint unsigned r_due[$];
  bit r_last[$];
  longint unsigned b_due[$];

  // handshake cycles of the transfers under test
  longint unsigned ar_cycles[$];
  longint unsigned aw_cycles[$];
  longint unsigned w_last_cycles[$];
  int unsigned delivered;
  int unsigned written;
  bit done_seen;
  bit busy_writing;

  // runs and compares for the count line
  int unsigned runs_measured = 0;
  int unsigned gaps_compared = 0;
  int unsigned beats_counted = 0;
  int unsigned completions_seen = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_due.delete();
      r_last.delete();
      b_due.delete();
    end else begin
      if (axi_req.ar_valid) begin
        for (int beat = 0; beat <= int'(axi_req.ar.len); beat++) begin
          automatic longint unsigned due = cycle + longint'(latency) + longint'(beat);
          if (r_due.size() > 0 && r_due[$] >= due) due = r_due[$] + 1;
          r_due.push_back(due);
          r_last.push_back(beat == int'(axi_req.ar.len));
        end
        ar_cycles.push_back(cycle);
      end
      if (axi_rsp.r_valid && axi_req.r_ready) begin
        void'(r_due.pop_front());
        void'(r_last.pop_front());
      end
      if (axi_req.aw_valid) aw_cycles.push_back(cycle);
      if (axi_req.w_valid && axi_req.w.last) begin
        b_due.push_back(cycle + longint'(latency));
        w_last_cycles.push_back(cycle);
      end
      if (axi_rsp.b_valid && axi_req.b_ready) void'(b_due.pop_front());

      // clients
      if (rd_data_valid[ReadClient]) delivered++;
      if (wr_data_valid[WriteClient] && wr_data_ready[WriteClient]) written++;
      if (wr_done_valid[WriteClient]) done_seen = 1;
    end
  end

  always @(negedge clk) begin
    axi_rsp = '0;
    axi_rsp.ar_ready = 1'b1;
    axi_rsp.aw_ready = 1'b1;
    axi_rsp.w_ready = 1'b1;
    if (rst_n && r_due.size() > 0 && r_due[0] <= cycle) begin
      axi_rsp.r_valid = 1'b1;
      axi_rsp.r.last  = r_last[0];
      axi_rsp.r.data  = {DataWidth / 32{32'h0001_0002}};
    end
    if (rst_n && b_due.size() > 0 && b_due[0] <= cycle) axi_rsp.b_valid = 1'b1;
  end

  // write data, one client beat after another from the request on
  always @(negedge clk) begin
    wr_data_valid = '0;
    wr_data = '0;
    if (rst_n && wr_req_valid[WriteClient] == 1'b0 && written < Beats && busy_writing) begin
      wr_data_valid[WriteClient] = 1'b1;
      wr_data[WriteClient].data  = {DataWidth / 32{32'(written)}};
      wr_data[WriteClient].strb  = '1;
      wr_data[WriteClient].last  = (written == Beats - 1);
    end
  end

  task automatic reset_dut();
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);
  endtask

  // The AR of load burst k + 8 must come at most L + 1 cycles after that of burst k, and the W
  // beat of output burst k + 8 at most L + 2 cycles after that of burst k. Below L = 7 the
  // bound is one burst a cycle instead.
  task automatic measure(int unsigned stride, int unsigned response);
    longint unsigned start;
    longint unsigned worst_read;
    longint unsigned worst_write;
    longint unsigned read_bound = longint'(response) + 1;
    longint unsigned write_bound = longint'(response) + 2;
    longint unsigned base = 64'h10_0000_0000;

    if (read_bound < longint'(Outstanding)) read_bound = longint'(Outstanding);
    if (write_bound < longint'(Outstanding)) write_bound = longint'(Outstanding);
    latency = response;
    ar_cycles.delete();
    aw_cycles.delete();
    w_last_cycles.delete();
    delivered = 0;
    written = 0;
    done_seen = 0;

    rd_req[ReadClient] = '{
        addr: AddrWidth'(base),
        beats: DmaBeatsWidth'(Beats),
        stride: StrideWidth'(stride),
        tag: 4'h3
    };
    wr_req[WriteClient] = '{
        addr: AddrWidth'(base + 64'h8_0000_0000),
        beats: DmaBeatsWidth'(Beats),
        stride: StrideWidth'(stride),
        tag: 4'h5
    };
    rd_req_valid[ReadClient] = 1'b1;
    wr_req_valid[WriteClient] = 1'b1;
    busy_writing = 1;
    start = cycle;
    fork
      begin
        do @(posedge clk); while (!rd_req_ready[ReadClient]);
        @(negedge clk);
        rd_req_valid[ReadClient] = 1'b0;
      end
      begin
        do @(posedge clk); while (!wr_req_ready[WriteClient]);
        @(negedge clk);
        wr_req_valid[WriteClient] = 1'b0;
      end
    join
    while (!(idle && done_seen && delivered == Beats) && cycle < start + Watchdog) @(negedge clk);
    busy_writing = 0;

    check(delivered == Beats, $sformatf(
          "stride %0d: %0d of %0d load beats delivered", stride, delivered, Beats));
    check(done_seen && written == Beats, $sformatf(
          "stride %0d: output took %0d of %0d beats, done %0d", stride, written, Beats, done_seen));
    check(
        ar_cycles.size() == Samples && w_last_cycles.size() == Samples && aw_cycles.size() == Samples,
        $sformatf(
        "stride %0d: %0d AR, %0d AW and %0d W, expected %0d single-beat bursts each",
        stride,
        ar_cycles.size(),
        aw_cycles.size(),
        w_last_cycles.size(),
        Samples
        ));
    beats_counted += delivered + written;
    if (done_seen) completions_seen++;
    if (ar_cycles.size() != Samples || w_last_cycles.size() != Samples) return;

    worst_read  = 0;
    worst_write = 0;
    for (int k = 0; k + Outstanding < Samples; k++) begin
      longint unsigned read_gap = ar_cycles[k+Outstanding] - ar_cycles[k];
      longint unsigned write_gap = w_last_cycles[k+Outstanding] - w_last_cycles[k];
      if (read_gap > worst_read) worst_read = read_gap;
      if (write_gap > worst_write) worst_write = write_gap;
      check(read_gap <= read_bound, $sformatf(
            "stride %0d, L %0d: AR of burst %0d came %0d cycles after burst %0d",
            stride,
            response,
            k + Outstanding,
            read_gap,
            k
            ));
      gaps_compared++;
      check(write_gap <= write_bound, $sformatf(
            "stride %0d, L %0d: W of burst %0d came %0d cycles after burst %0d",
            stride,
            response,
            k + Outstanding,
            write_gap,
            k
            ));
      gaps_compared++;
    end
    runs_measured++;
    $display(
        "stride %5d, L %3d: load 8 samples per %0d cycles (%.4f a cycle), output 8 per %0d (%.4f)",
        stride, response, worst_read,
        real'(Samples - Outstanding) / real'(ar_cycles[Samples-1] - ar_cycles[Outstanding-1]),
        worst_write,
        real'(Samples - Outstanding) / real'(w_last_cycles[Samples-1] - w_last_cycles[Outstanding-1]));
  endtask

  initial begin
    automatic int unsigned strides[3] = '{5, 64, 65535};
    automatic int unsigned responses[3] = '{3, 20, 100};
    automatic int unsigned planned_runs = $size(strides) * $size(responses);
    rd_req_valid = '0;
    rd_req = '0;
    rd_data_ready = '1;
    wr_req_valid = '0;
    wr_req = '0;
    busy_writing = 0;
    reset_dut();
    foreach (responses[m]) begin
      foreach (strides[k]) measure(strides[k], responses[m]);
    end

    $display(
        "dma rate: %0d runs measured (%0d planned), %0d gaps compared (%0d planned), %0d beats counted (%0d planned), %0d completions seen (%0d planned)",
        runs_measured, planned_runs, gaps_compared, planned_runs * 2 * (Samples - Outstanding),
        beats_counted, planned_runs * 2 * Beats, completions_seen, planned_runs);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

endmodule
