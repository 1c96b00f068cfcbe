`timescale 1ns / 1ps

module ppl_gls_tb;
  import ppl_gls_pkg::*;

  localparam int unsigned ClockHalfPeriod = 5;
  localparam int unsigned DriveSkew = 2;
  localparam int unsigned ResetAssertSkew = 3;
  localparam int unsigned ResetReleaseSkew = 1;
  localparam int unsigned PreResetCycles = 3;
  localparam int unsigned ResetCycles = 4;
  localparam int unsigned IdleCycles = 50;
  localparam int unsigned PollGap = 16;
  localparam longint unsigned JobCycles = 4000;
  localparam longint unsigned TimeoutCycles = 6000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ControlBits = 15;

  // memory slave
  localparam int unsigned MemoryBeats = 4096;
  localparam int unsigned QueueDepth = 16;
  localparam int unsigned MaxOutstanding = 8;
  localparam int unsigned ReadLatency = 20;
  localparam int unsigned WriteLatency = 8;
  localparam logic [1:0] BurstIncr = 2'b01;
  localparam logic [2:0] BeatSize = 3'd4;
  localparam logic [3:0] CacheModifiable = 4'b0011;

  // jobs
  localparam int unsigned MaxJobs = 16;
  localparam int unsigned MaxSamples = 16384;
  localparam logic [39:0] DringBase = 40'h0000;
  localparam logic [39:0] CringBase = 40'h0400;
  localparam int unsigned RingLog2 = 4;
  localparam logic [31:0] OutputFill = 32'hDEAD_BEEF;

  // registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegDringBaseLo = 12'h010;
  localparam logic [11:0] RegDringBaseHi = 12'h014;
  localparam logic [11:0] RegDringSize = 12'h018;
  localparam logic [11:0] RegDringProd = 12'h01C;
  localparam logic [11:0] RegCringBaseLo = 12'h030;
  localparam logic [11:0] RegCringBaseHi = 12'h034;
  localparam logic [11:0] RegCringSize = 12'h038;
  localparam logic [11:0] RegCringProd = 12'h03C;
  localparam logic [31:0] IdValue = 32'h5050_4C46;
  localparam logic [31:0] VersionValue = 32'h0001_0000;
  localparam logic [31:0] StatusIdle = 32'h0000_0002;
  localparam logic [31:0] CtrlEnable = 32'h0000_0001;
  localparam logic [31:0] CtrlIrqCpl = 32'h0000_0002;
  localparam logic [1:0] RespOkay = 2'b00;

  logic clk = 1'b0;
  logic rst_n;
  lite_req_t lite_req_drive;
  lite_req_t lite_req;
  lite_rsp_t lite_rsp;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp_drive;
  axi_rsp_t axi_rsp;
  logic irq;
  longint unsigned cycle = 0;

  bit trace;
  int errors = 0;
  bit monitor_on = 1'b0;

  always #(ClockHalfPeriod) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // inputs fall with reset itself
  assign lite_req = rst_n ? lite_req_drive : '0;
  assign axi_rsp  = rst_n ? axi_rsp_drive : '0;

  ppl_fft_top dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .lite_req_i(lite_req),
      .lite_rsp_o(lite_rsp),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp),
      .irq_o(irq)
  );

  string test_name;
  string vectors_path;

  task report();
    if (errors == 0) $display("gls %s: PASS (%0d cycles)", test_name, cycle);
    else $display("gls %s: FAIL (%0d errors)", test_name, errors);
    $finish;
  endtask

  // the run stops at the error limit, because an unknown output repeats on every cycle
  task automatic fail(input string text);
    errors++;
    $display("[%0d] ERROR %s", cycle, text);
    $fflush();
    if (errors == MaxErrors) report();
  endtask

  // control outputs
  function automatic logic [ControlBits-1:0] controls();
    return {
      lite_rsp.aw_ready,
      lite_rsp.w_ready,
      lite_rsp.b_valid,
      lite_rsp.ar_ready,
      lite_rsp.r_valid,
      axi_req.aw_valid,
      axi_req.w_valid,
      axi_req.b_ready,
      axi_req.ar_valid,
      axi_req.r_ready,
      irq,
      lite_rsp.b_resp,
      lite_rsp.r.resp
    };
  endfunction

  // every VALID and READY and irq, without the response codes
  function automatic logic [ControlBits-5:0] handshakes();
    logic [ControlBits-1:0] value;
    value = controls();
    return value[ControlBits-1:4];
  endfunction

  function automatic int unknown_bits(input logic [ControlBits-1:0] value);
    int count;
    count = 0;
    for (int b = 0; b < ControlBits; b++) if (value[b] !== 1'b0 && value[b] !== 1'b1) count++;
    return count;
  endfunction

  // A strobed-off byte lane of a write beat carries no data, so only strobed lanes must be known.
  function automatic bit strobed_known(input logic [DataWidth-1:0] data,
                                       input logic [StrobeWidth-1:0] strb);
    for (int lane = 0; lane < StrobeWidth; lane++) begin
      if (strb[lane] === 1'b1 && ^data[8*lane+:8] === 1'bx) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    if (monitor_on && rst_n === 1'b0) begin
      if (handshakes() !== '0) fail($sformatf("VALID, READY or irq not low in reset: %b", controls()));
    end else if (monitor_on) begin
      if (unknown_bits(controls()) != 0) fail($sformatf("control outputs unknown: %b", controls()));
      if (lite_rsp.r_valid === 1'b1 && ^lite_rsp.r === 1'bx) fail("lite R data unknown");
      if (axi_req.aw_valid === 1'b1 && ^axi_req.aw === 1'bx) fail("AW unknown");
      if (axi_req.ar_valid === 1'b1 && ^axi_req.ar === 1'bx) fail("AR unknown");
      if (axi_req.w_valid === 1'b1 &&
          (^axi_req.w.strb === 1'bx || ^axi_req.w.last === 1'bx ||
           !strobed_known(axi_req.w.data, axi_req.w.strb)))
        fail("W unknown");
    end
  end

  // register port
  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data);
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    logic [1:0] resp;

    @(posedge clk);
    #(DriveSkew);
    lite_req_drive.aw.addr = addr;
    lite_req_drive.aw.prot = '0;
    lite_req_drive.aw_valid = 1'b1;
    lite_req_drive.w.data = data;
    lite_req_drive.w.strb = '1;
    lite_req_drive.w_valid = 1'b1;
    lite_req_drive.b_ready = 1'b1;
    aw_done = 1'b0;
    w_done = 1'b0;
    while (!(aw_done && w_done)) begin
      @(negedge clk);
      aw_fire = lite_req.aw_valid && lite_rsp.aw_ready;
      w_fire  = lite_req.w_valid && lite_rsp.w_ready;
      @(posedge clk);
      #(DriveSkew);
      if (aw_fire) begin
        lite_req_drive.aw_valid = 1'b0;
        aw_done = 1'b1;
      end
      if (w_fire) begin
        lite_req_drive.w_valid = 1'b0;
        w_done = 1'b1;
      end
    end

    do @(negedge clk); while (lite_rsp.b_valid !== 1'b1);
    resp = lite_rsp.b_resp;
    @(posedge clk);
    #(DriveSkew);
    lite_req_drive.b_ready = 1'b0;
    if (resp !== RespOkay) fail($sformatf("write of 0x%03h returned %b", addr, resp));
  endtask

  // The read is presented at once, which is the first cycle after reset when called then.
  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data,
                           input bit first_cycle = 1'b0);
    bit ar_fire;
    logic [1:0] resp;

    if (!first_cycle) begin
      @(posedge clk);
      #(DriveSkew);
    end
    lite_req_drive.ar.addr = addr;
    lite_req_drive.ar.prot = '0;
    lite_req_drive.ar_valid = 1'b1;
    lite_req_drive.r_ready = 1'b1;
    ar_fire = 1'b0;
    while (!ar_fire) begin
      @(negedge clk);
      ar_fire = lite_req.ar_valid && lite_rsp.ar_ready;
      if (first_cycle && !ar_fire) fail("AR not accepted in the first cycle after reset");
      first_cycle = 1'b0;
      @(posedge clk);
      #(DriveSkew);
    end
    lite_req_drive.ar_valid = 1'b0;

    do @(negedge clk); while (lite_rsp.r_valid !== 1'b1);
    data = lite_rsp.r.data;
    resp = lite_rsp.r.resp;
    @(posedge clk);
    #(DriveSkew);
    lite_req_drive.r_ready = 1'b0;
    if (resp !== RespOkay) fail($sformatf("read of 0x%03h returned %b", addr, resp));
  endtask

  task automatic expect_register(input logic [11:0] addr, input logic [31:0] value,
                                 input bit first_cycle = 1'b0);
    logic [31:0] data;
    lite_read(addr, data, first_cycle);
    if (data !== value) fail($sformatf("register 0x%03h read %h, expected %h", addr, data, value));
  endtask

  // memory slave
  logic [DataWidth-1:0] memory[MemoryBeats];

  logic [AddrWidth-1:0] read_addr[QueueDepth];
  logic [7:0] read_len[QueueDepth];
  longint unsigned read_due[QueueDepth];
  int read_head = 0;
  int read_count = 0;
  int read_beat = 0;

  logic [AddrWidth-1:0] write_addr[QueueDepth];
  logic [7:0] write_len[QueueDepth];
  int write_head = 0;
  int write_count = 0;
  int write_beat = 0;

  longint unsigned response_due[QueueDepth];
  int response_head = 0;
  int response_count = 0;

  function automatic int beat_index(input logic [AddrWidth-1:0] addr);
    if (^addr === 1'bx || addr >= 40'(MemoryBeats * StrobeWidth)) return -1;
    return int'(addr >> 4);
  endfunction

  task automatic check_burst(input string channel, input axi_ax_t ax);
    logic [AddrWidth-1:0] last_byte;
    last_byte = ax.addr + 40'(ax.len) * 40'(StrobeWidth) + 40'(StrobeWidth - 1);
    if (ax.id !== '0 || ax.size !== BeatSize || ax.burst !== BurstIncr || ax.len > 8'd15 ||
        ax.lock !== 1'b0 || ax.cache !== CacheModifiable || ax.prot !== '0 || ax.qos !== '0)
      fail($sformatf("%s attributes %h", channel, ax));
    if (ax.addr[3:0] !== '0 || ax.addr[AddrWidth-1:8] !== last_byte[AddrWidth-1:8])
      fail($sformatf("%s burst at %h of %0d beats is unaligned or crosses 256 bytes", channel,
                     ax.addr, ax.len + 1));
    if (beat_index(last_byte) < 0) fail($sformatf("%s burst at %h outside memory", channel, ax.addr));
  endtask

  always begin : memory_slave
    bit ar_fire;
    bit r_fire;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    axi_ax_t ar;
    axi_ax_t aw;
    axi_w_t w;
    logic [StrobeWidth-1:0] strobe;
    logic [DataWidth-1:0] merged;
    int index;
    int slot;

    @(negedge clk);
    ar_fire = axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1;
    r_fire = axi_rsp.r_valid === 1'b1 && axi_req.r_ready === 1'b1;
    aw_fire = axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1;
    w_fire = axi_req.w_valid === 1'b1 && axi_rsp.w_ready === 1'b1;
    b_fire = axi_rsp.b_valid === 1'b1 && axi_req.b_ready === 1'b1;
    ar = axi_req.ar;
    aw = axi_req.aw;
    w = axi_req.w;

    @(posedge clk);
    #(DriveSkew);
    if (rst_n !== 1'b1) begin
      read_count = 0;
      read_beat = 0;
      write_count = 0;
      write_beat = 0;
      response_count = 0;
      axi_rsp_drive = '0;
    end else begin
      // completed beats
      if (r_fire) begin
        if (read_beat == int'(read_len[read_head])) begin
          read_beat = 0;
          read_head = (read_head + 1) % QueueDepth;
          read_count--;
        end else begin
          read_beat++;
        end
      end
      if (b_fire) begin
        response_head = (response_head + 1) % QueueDepth;
        response_count--;
      end
      if (w_fire) begin
        index = beat_index(write_addr[write_head]) + write_beat;
        strobe = w.strb;
        merged = memory[index];
        for (int lane = 0; lane < StrobeWidth; lane++) begin
          if (strobe[lane]) merged[8*lane+:8] = w.data >> (8 * lane);
        end
        memory[index] = merged;
        if (w.last !== (write_beat == int'(write_len[write_head])))
          fail($sformatf("WLAST %b on beat %0d of a %0d-beat burst", w.last, write_beat,
                         write_len[write_head] + 1));
        if (write_beat == int'(write_len[write_head])) begin
          write_beat = 0;
          write_head = (write_head + 1) % QueueDepth;
          write_count--;
          slot = (response_head + response_count) % QueueDepth;
          response_due[slot] = cycle + WriteLatency;
          response_count++;
        end else begin
          write_beat++;
        end
      end

      // new bursts
      if (ar_fire) begin
        if (trace) $display("[%0d] AR %h len %0d", cycle, ar.addr, ar.len);
        check_burst("AR", ar);
        if (read_count == MaxOutstanding) fail("more than eight reads outstanding");
        slot = (read_head + read_count) % QueueDepth;
        read_addr[slot] = ar.addr;
        read_len[slot] = ar.len;
        read_due[slot] = cycle + ReadLatency;
        read_count++;
      end
      if (aw_fire) begin
        if (trace) $display("[%0d] AW %h len %0d", cycle, aw.addr, aw.len);
        check_burst("AW", aw);
        if (write_count + response_count == MaxOutstanding) fail("more than eight writes outstanding");
        slot = (write_head + write_count) % QueueDepth;
        write_addr[slot] = aw.addr;
        write_len[slot] = aw.len;
        write_count++;
      end

      // channel outputs
      axi_rsp_drive = '0;
      axi_rsp_drive.ar_ready = 1'b1;
      axi_rsp_drive.aw_ready = 1'b1;
      axi_rsp_drive.w_ready = write_count != 0;
      if (read_count != 0 && cycle >= read_due[read_head]) begin
        axi_rsp_drive.r_valid = 1'b1;
        axi_rsp_drive.r.data = memory[beat_index(read_addr[read_head])+read_beat];
        axi_rsp_drive.r.last = read_beat == int'(read_len[read_head]);
        axi_rsp_drive.r.resp = RespOkay;
      end
      if (response_count != 0 && cycle >= response_due[response_head]) begin
        axi_rsp_drive.b_valid = 1'b1;
        axi_rsp_drive.b.resp  = RespOkay;
      end
    end
  end

  function automatic logic [31:0] memory_word(input logic [AddrWidth-1:0] addr);
    return memory[beat_index(addr)][32*addr[3:2]+:32];
  endfunction

  task automatic set_memory_word(input logic [AddrWidth-1:0] addr, input logic [31:0] value);
    memory[beat_index(addr)][32*addr[3:2]+:32] = value;
  endtask

  // reset from unknown state, a register read in the first cycle after it
  task automatic reset_from_unknown();
    int unknown;

    rst_n = 1'b1;
    lite_req_drive = '0;
    axi_rsp_drive = '0;
    repeat (PreResetCycles) @(posedge clk);
    @(negedge clk);
    unknown = unknown_bits(controls());
    $display("gls: %0d of %0d control output bits unknown before reset", unknown, ControlBits);
    if (unknown == 0) fail("no control output is unknown before reset, so reset proves nothing");

    @(posedge clk);
    #(ResetAssertSkew);
    rst_n = 1'b0;
    monitor_on = 1'b1;
    repeat (ResetCycles) @(posedge clk);
    #(ResetReleaseSkew);
    rst_n = 1'b1;
    expect_register(RegId, IdValue, 1'b1);
  endtask

  task automatic test_reset();
    expect_register(RegVersion, VersionValue);
    expect_register(RegStatus, StatusIdle);
    expect_register(RegDringSize, RingLog2);
    expect_register(RegCringProd, '0);
    repeat (IdleCycles) @(posedge clk);
  endtask

  // jobs from the reference model
  logic [255:0] job_desc[MaxJobs];
  int job_size[MaxJobs];
  int job_exponent[MaxJobs];
  int job_peak[MaxJobs];
  int job_sat[MaxJobs];
  int job_first[MaxJobs];
  logic [31:0] job_in[MaxSamples];
  logic [31:0] job_out[MaxSamples];
  int num_jobs;

  // Icarus lets $fscanf write only static variables, so this task and its scratch are static.
  logic [255:0] scan_desc;
  logic [31:0] scan_word;
  int scan_size;
  int scan_exponent;
  int scan_peak;
  int scan_sat;
  int scan_fields;
  int scan_file;

  task read_vectors(input string path);
    int total;
    scan_file = $fopen(path, "r");
    if (scan_file == 0) $fatal(1, "gls: cannot read %s", path);
    scan_fields = $fscanf(scan_file, "%d", num_jobs);
    if (scan_fields != 1 || num_jobs < 1 || num_jobs > MaxJobs)
      $fatal(1, "gls: bad job count in %s", path);
    total = 0;
    for (int j = 0; j < num_jobs; j++) begin
      scan_fields = $fscanf(scan_file, "%h %d %d %d %d", scan_desc, scan_size, scan_exponent,
                            scan_peak, scan_sat);
      if (scan_fields != 5 || total + scan_size > MaxSamples)
        $fatal(1, "gls: bad job %0d in %s", j, path);
      job_desc[j] = scan_desc;
      job_size[j] = scan_size;
      job_exponent[j] = scan_exponent;
      job_peak[j] = scan_peak;
      job_sat[j] = scan_sat;
      job_first[j] = total;
      for (int n = 0; n < 2 * scan_size; n++) begin
        scan_fields = $fscanf(scan_file, "%h", scan_word);
        if (scan_fields != 1) $fatal(1, "gls: job %0d of %s is short", j, path);
        if (n < scan_size) job_in[total+n] = scan_word;
        else job_out[total+n-scan_size] = scan_word;
      end
      total += scan_size;
    end
    $fclose(scan_file);
  endtask

  task automatic test_jobs(input string path);
    logic [39:0] src;
    logic [39:0] dst;
    int src_stride;
    int dst_stride;
    logic [127:0] record;
    logic [127:0] expected;
    logic [31:0] produced;
    logic [31:0] word;
    longint unsigned start;
    int wrong;
    int checked;

    read_vectors(path);
    for (int b = 0; b < MemoryBeats; b++) memory[b] = '0;
    for (int j = 0; j < num_jobs; j++) begin
      src = job_desc[j][71:32];
      dst = job_desc[j][135:96];
      src_stride = int'(job_desc[j][175:160]);
      dst_stride = int'(job_desc[j][191:176]);
      for (int beat = 0; beat < 2; beat++)
        memory[beat_index(DringBase+40'(32*j+16*beat))] = job_desc[j][128*beat+:128];
      for (int n = 0; n < job_size[j]; n++)
        set_memory_word(src + 40'(4 * n * src_stride), job_in[job_first[j]+n]);

      // the whole output span, so that a write between samples shows
      for (int w = 0; w <= (job_size[j] - 1) * dst_stride; w++)
        set_memory_word(dst + 40'(4 * w), OutputFill);
    end

    lite_write(RegDringBaseLo, DringBase[31:0]);
    lite_write(RegDringBaseHi, 32'(DringBase[39:32]));
    lite_write(RegDringSize, RingLog2);
    lite_write(RegCringBaseLo, CringBase[31:0]);
    lite_write(RegCringBaseHi, 32'(CringBase[39:32]));
    lite_write(RegCringSize, RingLog2);
    lite_write(RegCtrl, CtrlEnable | CtrlIrqCpl);
    start = cycle;
    lite_write(RegDringProd, num_jobs);

    produced = '0;
    while (produced != num_jobs && cycle - start < JobCycles) begin
      repeat (PollGap) @(posedge clk);
      lite_read(RegCringProd, word);
      if (word != produced) begin
        $display("gls: %0d records at cycle %0d", word, cycle);
        $fflush();
      end
      produced = word;
    end
    if (produced != num_jobs) begin
      fail($sformatf("%0d of %0d records after %0d cycles", produced, num_jobs, JobCycles));
      return;
    end
    $display("gls: %0d jobs completed in %0d cycles", num_jobs, cycle - start);
    expect_register(RegStatus, StatusIdle);
    if (irq !== 1'b1) fail("irq low with records returned and IRQ_CPL_EN set");

    checked = 0;
    for (int j = 0; j < num_jobs; j++) begin
      record = memory[beat_index(CringBase+40'(16*j))];
      expected = '0;
      expected[0] = 1'b1;
      expected[31:16] = job_desc[j][31:16];
      expected[39:32] = 8'(job_exponent[j]);
      expected[63:48] = 16'(j);
      expected[79:64] = 16'(job_peak[j]);
      expected[95:80] = 16'(job_sat[j]);
      if (record !== expected) fail($sformatf("record %0d is %h, expected %h", j, record, expected));

      dst = job_desc[j][135:96];
      dst_stride = int'(job_desc[j][191:176]);
      for (int w = 0; w <= (job_size[j] - 1) * dst_stride; w++) begin
        if (w % dst_stride != 0 && memory_word(dst + 40'(4 * w)) !== OutputFill)
          fail($sformatf("job %0d wrote word %0d between its samples", j, w));
      end

      wrong = 0;
      for (int k = 0; k < job_size[j]; k++) begin
        word = memory_word(dst + 40'(4 * k * dst_stride));
        if (word !== job_out[job_first[j]+k]) begin
          if (wrong < 4)
            fail($sformatf("job %0d sample %0d is %h, expected %h", j, k, word,
                           job_out[job_first[j]+k]));
          wrong++;
        end
        checked++;
      end
      if (wrong != 0) fail($sformatf("job %0d: %0d of %0d samples wrong", j, wrong, job_size[j]));
    end
    $display("gls: %0d records and %0d output samples compared", num_jobs, checked);
  endtask


  // a handshake that never completes ends the run here
  always @(posedge clk) begin
    if (cycle == TimeoutCycles) begin
      fail("no result within the cycle limit");
      report();
    end
  end

  initial begin
    trace = $test$plusargs("TRACE");
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "reset";
    if (!$value$plusargs("VECTORS=%s", vectors_path)) vectors_path = "gls_jobs.txt";

    reset_from_unknown();
    if (test_name == "reset") test_reset();
    else if (test_name == "jobs") test_jobs(vectors_path);
    else fail($sformatf("unknown test %s", test_name));

    @(posedge clk);
    report();
  end

endmodule
