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
  localparam longint unsigned TimeoutCycles = 12000;
  localparam int unsigned MaxErrors = 20;
  localparam int unsigned ControlBits = 15;

  // memory slave
  localparam int unsigned MemoryBeats = 8192;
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
  localparam int unsigned NumBatches = 3;
  localparam int unsigned FirstBatch = 0;
  localparam int unsigned ResetBatch = 1;
  localparam int unsigned LastBatch = 2;
  localparam int unsigned RingLog2 = 4;
  localparam int unsigned RingSlots = 1 << RingLog2;
  localparam int unsigned DescBytes = 32;
  localparam int unsigned RecordBytes = 16;
  localparam logic [31:0] OutputFill = 32'hDEAD_BEEF;
  localparam int unsigned NoJob = MaxJobs;
  localparam int unsigned RecordJob = MaxJobs + 1;
  localparam int NoInjection = -1;

  // the rings of the first two batches, and fresh ones after the reset
  localparam int unsigned NumRingSets = 2;
  localparam logic [39:0] DringBase = 40'h0000;
  localparam logic [39:0] CringBase = 40'h0400;
  localparam logic [39:0] RingSetSpacing = 40'h0800;
  localparam int NoRing = -1;

  // completion codes
  localparam int unsigned ErrorNone = 0;
  localparam int unsigned ErrorLoad = 7;
  localparam int unsigned ErrorDrain = 8;

  // a failed load may still present a burst up to two cycles after its error beat
  localparam longint unsigned LoadErrorCutoff = 2;

  // reset once the first job of its batch has written this many output beats
  localparam int unsigned ResetOutputBeats = 20;

  // registers
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegVersion = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegDringBaseLo = 12'h010;
  localparam logic [11:0] RegDringBaseHi = 12'h014;
  localparam logic [11:0] RegDringSize = 12'h018;
  localparam logic [11:0] RegDringProd = 12'h01C;
  localparam logic [11:0] RegDringCons = 12'h020;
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
  localparam logic [1:0] RespSlverr = 2'b10;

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
  function automatic bit w_known(input axi_w_t w);
    logic [  DataWidth-1:0] data;
    logic [StrobeWidth-1:0] strb;
    data = w.data;
    strb = w.strb;
    if (^strb === 1'bx || ^w.last === 1'bx) return 1'b0;
    for (int lane = 0; lane < StrobeWidth; lane++) begin
      if (strb[lane] === 1'b1 && ^data[8*lane+:8] === 1'bx) return 1'b0;
    end
    return 1'b1;
  endfunction

  always @(negedge clk) begin
    if (monitor_on && rst_n === 1'b0) begin
      if (handshakes() !== '0)
        fail($sformatf("VALID, READY or irq not low in reset: %b", controls()));
    end else if (monitor_on) begin
      if (unknown_bits(controls()) != 0) fail($sformatf("control outputs unknown: %b", controls()));
      if (lite_rsp.r_valid === 1'b1 && ^lite_rsp.r === 1'bx) fail("lite R data unknown");
      if (axi_req.aw_valid === 1'b1 && ^axi_req.aw === 1'bx) fail("AW unknown");
      if (axi_req.ar_valid === 1'b1 && ^axi_req.ar === 1'bx) fail("AR unknown");
      if (axi_req.w_valid === 1'b1 && !w_known(axi_req.w)) fail("W unknown");
    end
  end

  // register port
  task automatic lite_response(input bit read, input logic [11:0] addr, output logic [31:0] data);
    logic [1:0] resp;

    do @(negedge clk); while ((read ? lite_rsp.r_valid : lite_rsp.b_valid) !== 1'b1);
    data = lite_rsp.r.data;
    resp = read ? lite_rsp.r.resp : lite_rsp.b_resp;
    @(posedge clk);
    #(DriveSkew);
    if (read) lite_req_drive.r_ready = 1'b0;
    else lite_req_drive.b_ready = 1'b0;
    if (resp !== RespOkay)
      fail($sformatf("%s of 0x%03h returned %b", read ? "read" : "write", addr, resp));
  endtask

  task automatic lite_write(input logic [11:0] addr, input logic [31:0] data);
    bit aw_done;
    bit w_done;
    bit aw_fire;
    bit w_fire;
    logic [31:0] unused;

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
    lite_response(1'b0, addr, unused);
  endtask

  // The read is presented at once, which is the first cycle after reset when called then.
  task automatic lite_read(input logic [11:0] addr, output logic [31:0] data,
                           input bit first_cycle = 1'b0);
    bit ar_fire;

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
    lite_response(1'b1, addr, data);
  endtask

  task automatic expect_register(input logic [11:0] addr, input logic [31:0] value,
                                 input bit first_cycle = 1'b0);
    logic [31:0] data;
    lite_read(addr, data, first_cycle);
    if (data !== value) fail($sformatf("register 0x%03h read %h, expected %h", addr, data, value));
  endtask

  // jobs from the reference model
  logic [255:0] job_desc[MaxJobs];
  int job_size[MaxJobs];
  int job_exponent[MaxJobs];
  int job_peak[MaxJobs];
  int job_sat[MaxJobs];
  int job_error[MaxJobs];
  int job_injection[MaxJobs];
  int job_batch[MaxJobs];
  int job_first[MaxJobs];
  logic [31:0] job_in[MaxSamples];
  logic [31:0] job_out[MaxSamples];
  int num_jobs;

  // place of each job on its rings
  int job_ring[MaxJobs];
  int job_index[MaxJobs];

  // byte spans, widened to whole beats
  logic [AddrWidth-1:0] src_low[MaxJobs];
  logic [AddrWidth-1:0] src_high[MaxJobs];
  logic [AddrWidth-1:0] dst_low[MaxJobs];
  logic [AddrWidth-1:0] dst_high[MaxJobs];

  // bus traffic of each job
  bit job_posted[MaxJobs];
  int job_reads[MaxJobs];
  int job_beats[MaxJobs];
  int stray_reads[MaxJobs];
  int stray_writes[MaxJobs];
  int live_ring = NoRing;
  int records_written = 0;

  // R error injection
  int inject_job = NoInjection;
  int inject_beat;
  bit inject_armed = 1'b0;
  bit inject_done = 1'b0;
  longint unsigned inject_cycle;

  function automatic bit job_silent(input int job);
    return job_error[job] != ErrorNone && job_error[job] != ErrorDrain;
  endfunction

  function automatic bit job_rejected(input int job);
    return job_silent(job) && job_error[job] != ErrorLoad;
  endfunction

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
  int write_job[QueueDepth];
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
      fail($sformatf(
           "%s burst at %h of %0d beats is unaligned or crosses 256 bytes",
           channel,
           ax.addr,
           ax.len + 1
           ));
    if (beat_index(last_byte) < 0)
      fail($sformatf("%s burst at %h outside memory", channel, ax.addr));
  endtask

  function automatic bit overlaps(input axi_ax_t ax, input logic [AddrWidth-1:0] low,
                                  input logic [AddrWidth-1:0] high);
    logic [AddrWidth-1:0] last_byte;
    last_byte = ax.addr + 40'(ax.len) * 40'(StrobeWidth) + 40'(StrobeWidth - 1);
    return ax.addr <= high && last_byte >= low;
  endfunction

  function automatic bit in_ring(input axi_ax_t ax, input bit records);
    logic [AddrWidth-1:0] base;
    int unsigned entry_bytes;
    if (live_ring == NoRing) return 1'b0;
    base = (records ? CringBase : DringBase) + RingSetSpacing * 40'(live_ring);
    entry_bytes = records ? RecordBytes : DescBytes;
    return ax.addr >= base &&
        ax.addr + 40'(ax.len) * 40'(StrobeWidth) < base + 40'(RingSlots * entry_bytes);
  endfunction

  // only the first stray burst of a job in each direction fails, so the later checks still report
  task automatic stray(input int job, input bit write, input string text);
    if (write) stray_writes[job]++;
    else stray_reads[job]++;
    if ((write ? stray_writes[job] : stray_reads[job]) == 1) fail(text);
  endtask

  // Every AR must fetch from the live descriptor ring or load a posted job, and a failed load
  // must stop issuing within the cutoff.
  task automatic classify_read(input axi_ax_t ar, input longint unsigned when);
    int job;
    job = NoJob;
    for (int j = 0; j < num_jobs; j++) if (overlaps(ar, src_low[j], src_high[j])) job = j;

    if (job != NoJob) begin
      job_reads[job]++;
      if (!job_posted[job])
        stray(job, 1'b0, $sformatf(
              "AR at %h reads job %0d, which is not posted or was reset", ar.addr, job));
      else if (job_rejected(job))
        stray(job, 1'b0, $sformatf(
              "AR at %h reads job %0d, which failed its descriptor check", ar.addr, job));
      else if (job == inject_job && inject_done && when > inject_cycle + LoadErrorCutoff)
        stray(job, 1'b0, $sformatf(
              "AR at %h for job %0d presented %0d cycles after its R error",
              ar.addr,
              job,
              when - inject_cycle
              ));
    end else if (!in_ring(ar, 1'b0)) begin
      fail($sformatf("AR at %h outside the live descriptor ring and every input", ar.addr));
    end
  endtask

  // Every AW must write a posted job's output or the next record slot of the live ring.
  task automatic classify_write(input axi_ax_t aw, output int job);
    int slot;
    job = NoJob;
    for (int j = 0; j < num_jobs; j++) if (overlaps(aw, dst_low[j], dst_high[j])) job = j;

    if (job != NoJob) begin
      if (!job_posted[job])
        stray(job, 1'b1, $sformatf(
              "AW at %h writes job %0d, which is not posted or was reset", aw.addr, job));
      else if (job_silent(job))
        stray(job, 1'b1, $sformatf(
              "AW at %h writes the output of job %0d, which must write none", aw.addr, job));
    end else if (in_ring(aw, 1'b1)) begin
      job  = RecordJob;
      slot = int'((aw.addr - CringBase - RingSetSpacing * 40'(live_ring)) / 40'(RecordBytes));
      if (aw.len != 0 || slot != records_written % RingSlots)
        fail($sformatf(
             "record write of %0d beats to slot %0d, expected one beat to slot %0d",
             aw.len + 1,
             slot,
             records_written % RingSlots
             ));
      records_written++;
    end else begin
      fail($sformatf("AW at %h outside the live completion ring and every output", aw.addr));
    end
  endtask

  always begin : memory_slave
    bit ar_fire;
    bit r_fire;
    bit aw_fire;
    bit w_fire;
    bit b_fire;
    bit r_injected;
    longint unsigned fire_cycle;
    axi_ax_t ar;
    axi_ax_t aw;
    axi_w_t w;
    logic [StrobeWidth-1:0] strobe;
    logic [DataWidth-1:0] merged;
    int index;
    int slot;
    int job;

    @(negedge clk);
    ar_fire = axi_req.ar_valid === 1'b1 && axi_rsp.ar_ready === 1'b1;
    r_fire = axi_rsp.r_valid === 1'b1 && axi_req.r_ready === 1'b1;
    aw_fire = axi_req.aw_valid === 1'b1 && axi_rsp.aw_ready === 1'b1;
    w_fire = axi_req.w_valid === 1'b1 && axi_rsp.w_ready === 1'b1;
    b_fire = axi_rsp.b_valid === 1'b1 && axi_req.b_ready === 1'b1;
    fire_cycle = cycle;
    ar = axi_req.ar;
    aw = axi_req.aw;
    w = axi_req.w;

    // the port counts as in reset until the block's first reset
    @(posedge clk);
    #(DriveSkew);
    if (rst_n !== 1'b1 || !monitor_on) begin
      read_count = 0;
      read_beat = 0;
      write_count = 0;
      write_beat = 0;
      response_count = 0;
      r_injected = 1'b0;
      axi_rsp_drive = '0;
    end else begin
      // completed beats
      if (r_fire) begin
        if (r_injected) begin
          inject_armed = 1'b0;
          inject_done  = 1'b1;
          inject_cycle = fire_cycle;
        end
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
        index  = beat_index(write_addr[write_head]) + write_beat;
        strobe = w.strb;
        merged = memory[index];
        for (int lane = 0; lane < StrobeWidth; lane++) begin
          if (strobe[lane]) merged[8*lane+:8] = 8'(w.data >> (8 * lane));
        end
        memory[index] = merged;
        if (write_job[write_head] < int'(NoJob)) job_beats[write_job[write_head]]++;
        if (w.last !== (write_beat == int'(write_len[write_head])))
          fail($sformatf(
               "WLAST %b on beat %0d of a %0d-beat burst",
               w.last,
               write_beat,
               write_len[write_head] + 1
               ));
        if (write_beat == int'(write_len[write_head])) begin
          write_beat = 0;
          write_head = (write_head + 1) % QueueDepth;
          write_count--;
          slot = (response_head + response_count) % QueueDepth;
          response_due[slot] = cycle + longint'(WriteLatency);
          response_count++;
        end else begin
          write_beat++;
        end
      end

      // new bursts
      if (ar_fire) begin
        if (trace) $display("[%0d] AR %h len %0d", cycle, ar.addr, ar.len);
        check_burst("AR", ar);
        classify_read(ar, fire_cycle);
        if (read_count == MaxOutstanding) fail("more than eight reads outstanding");
        slot = (read_head + read_count) % QueueDepth;
        read_addr[slot] = ar.addr;
        read_len[slot] = ar.len;
        read_due[slot] = cycle + longint'(ReadLatency);
        read_count++;
      end
      if (aw_fire) begin
        if (trace) $display("[%0d] AW %h len %0d", cycle, aw.addr, aw.len);
        check_burst("AW", aw);
        classify_write(aw, job);
        if (write_count + response_count == MaxOutstanding)
          fail("more than eight writes outstanding");
        slot = (write_head + write_count) % QueueDepth;
        write_addr[slot] = aw.addr;
        write_len[slot] = aw.len;
        write_job[slot] = job;
        write_count++;
      end

      // channel outputs
      axi_rsp_drive = '0;
      axi_rsp_drive.ar_ready = 1'b1;
      axi_rsp_drive.aw_ready = 1'b1;
      axi_rsp_drive.w_ready = write_count != 0;
      r_injected = 1'b0;
      if (read_count != 0 && cycle >= read_due[read_head]) begin
        index = beat_index(read_addr[read_head]) + read_beat;
        r_injected = inject_armed && index == inject_beat;
        axi_rsp_drive.r_valid = 1'b1;
        axi_rsp_drive.r.data = memory[index];
        axi_rsp_drive.r.last = read_beat == int'(read_len[read_head]);
        axi_rsp_drive.r.resp = r_injected ? RespSlverr : RespOkay;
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
`ifdef PPL_GLS_TWO_STATE
    $display("gls: two-state simulation, so unknown outputs before reset are not required");
`else
    if (unknown == 0) fail("no control output is unknown before reset, so reset proves nothing");
`endif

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

  // Icarus lets $fscanf write only static variables, so this task and its scratch are static.
  logic [255:0] scan_desc;
  logic [31:0] scan_word;
  int scan_size;
  int scan_exponent;
  int scan_peak;
  int scan_sat;
  int scan_error;
  int scan_injection;
  int scan_batch;
  int scan_fields;
  int scan_file;

  task read_vectors(input string path);
    int total;
    int words;
    scan_file = $fopen(path, "r");
    if (scan_file == 0) $fatal(1, "gls: cannot read %s", path);
    scan_fields = $fscanf(scan_file, "%d", num_jobs);
    if (scan_fields != 1 || num_jobs < 1 || num_jobs > MaxJobs)
      $fatal(1, "gls: bad job count in %s", path);
    total = 0;
    for (int j = 0; j < num_jobs; j++) begin
      scan_fields = $fscanf(
          scan_file,
          "%h %d %d %d %d %d %d %d",
          scan_desc,
          scan_size,
          scan_exponent,
          scan_peak,
          scan_sat,
          scan_error,
          scan_injection,
          scan_batch
      );
      if (scan_fields != 8 || scan_size < 1 || total + scan_size > MaxSamples ||
          scan_batch < 0 || scan_batch >= NumBatches || scan_injection >= scan_size)
        $fatal(1, "gls: bad job %0d in %s", j, path);
      job_desc[j] = scan_desc;
      job_size[j] = scan_size;
      job_exponent[j] = scan_exponent;
      job_peak[j] = scan_peak;
      job_sat[j] = scan_sat;
      job_error[j] = scan_error;
      job_injection[j] = scan_injection;
      job_batch[j] = scan_batch;
      job_first[j] = total;

      // a job that completes with an error lists no output
      words = scan_error == ErrorNone ? 2 * scan_size : scan_size;
      for (int n = 0; n < words; n++) begin
        scan_fields = $fscanf(scan_file, "%h", scan_word);
        if (scan_fields != 1) $fatal(1, "gls: job %0d of %s is short", j, path);
        if (n < scan_size) job_in[total+n] = scan_word;
        else job_out[total+n-scan_size] = scan_word;
      end
      total += scan_size;
    end
    $fclose(scan_file);
  endtask

  function automatic logic [39:0] src_of(input int job);
    return job_desc[job][71:32];
  endfunction

  function automatic logic [39:0] dst_of(input int job);
    return job_desc[job][135:96];
  endfunction

  function automatic int src_stride_of(input int job);
    return int'(job_desc[job][175:160]);
  endfunction

  function automatic int dst_stride_of(input int job);
    return int'(job_desc[job][191:176]);
  endfunction

  function automatic logic [39:0] record_addr(input int job);
    int slot;
    slot = job_index[job] % int'(RingSlots);
    return CringBase + RingSetSpacing * 40'(job_ring[job]) + 40'(RecordBytes) * 40'(slot);
  endfunction

  function automatic logic [39:0] last_word(input logic [39:0] base, input int size,
                                            input int stride);
    int words;
    words = (size - 1) * stride;
    return base + 40'(4) * 40'(words);
  endfunction

  function automatic logic [127:0] expected_record(input int job);
    logic [127:0] record;
    record = '0;
    record[0] = 1'b1;
    record[7:4] = 4'(job_error[job]);
    record[31:16] = job_desc[job][31:16];
    record[39:32] = 8'(job_exponent[job]);
    record[63:48] = 16'(job_index[job]);
    record[79:64] = 16'(job_peak[job]);
    record[95:80] = 16'(job_sat[job]);
    return record;
  endfunction

  // the last batch runs on fresh rings after the reset
  function automatic int ring_of(input int batch);
    return batch == LastBatch ? 1 : 0;
  endfunction

  // descriptors on their rings, inputs, and outputs filled so that any write shows
  task automatic place_jobs();
    int count[NumRingSets];
    int ring;
    logic [39:0] desc_addr;

    for (int b = 0; b < MemoryBeats; b++) memory[b] = '0;
    for (int r = 0; r < NumRingSets; r++) count[r] = 0;
    for (int j = 0; j < num_jobs; j++) begin
      ring = ring_of(job_batch[j]);
      job_ring[j] = ring;
      job_index[j] = count[ring];
      count[ring]++;
      desc_addr = DringBase + RingSetSpacing * 40'(ring) + 40'(DescBytes * job_index[j]);
      for (int beat = 0; beat < DescBytes / StrobeWidth; beat++) begin
        memory[beat_index(desc_addr+40'(StrobeWidth*beat))] = job_desc[j][128*beat+:128];
      end

      src_low[j]  = src_of(j) & ~40'(StrobeWidth - 1);
      src_high[j] = last_word(src_of(j), job_size[j], src_stride_of(j)) | 40'(StrobeWidth - 1);
      dst_low[j]  = dst_of(j) & ~40'(StrobeWidth - 1);
      dst_high[j] = last_word(dst_of(j), job_size[j], dst_stride_of(j)) | 40'(StrobeWidth - 1);
      for (int n = 0; n < job_size[j]; n++) begin
        set_memory_word(src_of(j) + 40'(4 * n * src_stride_of(j)), job_in[job_first[j]+n]);
      end
      for (int w = 0; w <= (job_size[j] - 1) * dst_stride_of(j); w++) begin
        set_memory_word(dst_of(j) + 40'(4 * w), OutputFill);
      end

      if (job_injection[j] != NoInjection) begin
        if (inject_job != NoInjection)
          $fatal(1, "gls: R errors in jobs %0d and %0d", inject_job, j);
        inject_job   = j;
        inject_beat  = beat_index(src_of(j) + 40'(4 * job_injection[j] * src_stride_of(j)));
        inject_armed = 1'b1;
      end
    end
    for (int r = 0; r < NumRingSets; r++)
      if (count[r] > int'(RingSlots)) $fatal(1, "gls: ring %0d holds %0d jobs", r, count[r]);
  endtask

  task automatic set_up_rings(input int ring);
    logic [39:0] dring;
    logic [39:0] cring;
    dring = DringBase + RingSetSpacing * 40'(ring);
    cring = CringBase + RingSetSpacing * 40'(ring);
    lite_write(RegDringBaseLo, dring[31:0]);
    lite_write(RegDringBaseHi, 32'(dring[39:32]));
    lite_write(RegDringSize, RingLog2);
    lite_write(RegCringBaseLo, cring[31:0]);
    lite_write(RegCringBaseHi, 32'(cring[39:32]));
    lite_write(RegCringSize, RingLog2);
    lite_write(RegCtrl, CtrlEnable | CtrlIrqCpl);
  endtask

  // the producer index counts on from the earlier batches on the same ring
  task automatic post_batch(input int batch, output int posted);
    int ring;
    ring   = ring_of(batch);
    posted = 0;
    for (int j = 0; j < num_jobs; j++) begin
      if (job_batch[j] == batch) job_posted[j] = 1'b1;
      if (job_batch[j] <= batch && job_ring[j] == ring) posted++;
    end
    lite_write(RegDringProd, posted);
  endtask

  task automatic wait_records(input int expected, output bit done);
    longint unsigned start;
    logic [31:0] produced;
    logic [31:0] word;

    start = cycle;
    produced = '0;
    while (produced != expected && cycle - start < JobCycles) begin
      repeat (PollGap) @(posedge clk);
      lite_read(RegCringProd, word);
      if (word != produced) begin
        $display("gls: %0d records at cycle %0d", word, cycle);
        $fflush();
      end
      produced = word;
    end
    done = produced == expected;
    if (!done)
      fail($sformatf("%0d of %0d records after %0d cycles", produced, expected, JobCycles));
    else $display("gls: %0d records in %0d cycles", expected, cycle - start);
  endtask

  // A job cut by reset leaves each sample old or final, and its record slot old or whole.
  task automatic check_output(input int job, input bit cut, inout int checked);
    logic [127:0] record;
    logic [127:0] expected;
    logic [31:0] word;
    logic [31:0] sample;
    string name;
    int stride;
    int written;
    int wrong;
    bit on_sample;

    name = $sformatf("job %0d", job);
    if (cut) name = {"reset ", name};
    record   = memory[beat_index(record_addr(job))];
    expected = expected_record(job);
    if (record !== expected && !(cut && record === '0))
      fail($sformatf("record slot of %s holds %h, expected %h", name, record, expected));

    stride  = dst_stride_of(job);
    written = 0;
    wrong   = 0;
    for (int w = 0; w <= (job_size[job] - 1) * stride; w++) begin
      word = memory_word(dst_of(job) + 40'(4 * w));
      on_sample = w % stride == 0 && !job_silent(job);
      sample = on_sample ? job_out[job_first[job]+w/stride] : OutputFill;
      if (on_sample && word === sample) written++;
      else if (word !== OutputFill || (on_sample && !cut)) begin
        if (wrong < 4)
          fail($sformatf("%s word %0d of its output is %h, expected %h", name, w, word, sample));
        wrong++;
      end
    end
    if (wrong != 0) fail($sformatf("%s: %0d words of its output wrong", name, wrong));

    if (cut)
      $display(
          "gls: %s left %0d of %0d samples written, record slot %s",
          name,
          written,
          job_size[job],
          record === '0 ? "empty" : "whole"
      );
    else if (!job_silent(job)) checked += job_size[job];
  endtask

  // a batch on its rings, the first one with the load error and the rejected descriptor
  task automatic run_batch(input int batch, inout int checked);
    int ring;
    int posted;
    bit done;

    ring = ring_of(batch);
    set_up_rings(ring);
    live_ring = ring;
    post_batch(batch, posted);
    wait_records(posted, done);
    if (!done) return;
    expect_register(RegStatus, StatusIdle);
    expect_register(RegDringCons, posted);
    if (irq !== 1'b1) fail("irq low with records returned and IRQ_CPL_EN set");
    if (inject_job != NoInjection && !inject_done)
      fail($sformatf("the R error beat of job %0d was never accepted", inject_job));

    for (int j = 0; j < num_jobs; j++) begin
      if (job_batch[j] != batch) continue;
      check_output(j, 1'b0, checked);
      if (job_desc[j][14:13] != 2'd0)
        $display(
            "gls: job %0d in mode %0d has exponent %0d, peak %0d and %0d saturation events",
            j,
            job_desc[j][14:13],
            job_exponent[j],
            job_peak[j],
            job_sat[j]
        );
      if (job_error[j] != ErrorNone)
        $display(
            "gls: job %0d, expected to end with code %0d, made %0d read bursts",
            j,
            job_error[j],
            job_reads[j]
        );
    end
  endtask

  // The second batch is reset while its first job writes its output, with the memory's port
  // reset together, and the first register access comes in the first cycle after reset.
  task automatic run_reset_batch();
    longint unsigned start;
    int posted;
    int first;
    int queued;

    first = NoJob;
    for (int j = 0; j < num_jobs && first == NoJob; j++) if (job_batch[j] == ResetBatch) first = j;
    if (first == NoJob) begin
      fail("no job to reset in flight");
      return;
    end

    post_batch(ResetBatch, posted);
    start = cycle;
    while (job_beats[first] < ResetOutputBeats && cycle - start < JobCycles) @(posedge clk);
    if (job_beats[first] < ResetOutputBeats) begin
      fail($sformatf(
           "job %0d wrote %0d output beats in %0d cycles", first, job_beats[first], JobCycles));
      return;
    end

    // in flight means no record yet, queued means no output yet
    queued = 0;
    for (int j = first + 1; j < num_jobs; j++) begin
      if (job_batch[j] != ResetBatch) continue;
      $display("gls: at reset job %0d has %0d read bursts and %0d output beats", j, job_reads[j],
               job_beats[j]);
      if (job_beats[j] == 0) queued++;
    end
    if (records_written > job_index[first])
      fail($sformatf(
           "%0d records written before the reset, so job %0d is not in flight",
           records_written,
           first
           ));
    if (queued == 0) fail($sformatf("no job queued behind job %0d at the reset", first));
    $display("gls: reset at cycle %0d, job %0d in its output with %0d beats, %0d jobs queued",
             cycle, first, job_beats[first], queued);

    @(posedge clk);
    #(ResetAssertSkew);
    rst_n = 1'b0;
    for (int j = 0; j < num_jobs; j++) job_posted[j] = 1'b0;
    live_ring = NoRing;
    records_written = 0;
    repeat (ResetCycles) @(posedge clk);
    #(ResetReleaseSkew);
    rst_n = 1'b1;
    expect_register(RegCringProd, '0, 1'b1);
    expect_register(RegDringCons, '0);
    expect_register(RegCtrl, '0);
    expect_register(RegStatus, StatusIdle);

    // any transfer of a forgotten job shows here or later
    repeat (IdleCycles) @(posedge clk);
  endtask

  task automatic test_jobs(input string path);
    int checked;

    read_vectors(path);
    place_jobs();
    checked = 0;
    run_batch(FirstBatch, checked);
    run_reset_batch();
    run_batch(LastBatch, checked);
    for (int j = 0; j < num_jobs; j++)
      if (job_batch[j] == ResetBatch) check_output(j, 1'b1, checked);
    for (int j = 0; j < num_jobs; j++)
      if (stray_reads[j] + stray_writes[j] != 0)
        $display(
            "gls: job %0d made %0d stray read and %0d stray write bursts",
            j,
            stray_reads[j],
            stray_writes[j]
        );
    $display("gls: %0d jobs, %0d output samples compared", num_jobs, checked);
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
