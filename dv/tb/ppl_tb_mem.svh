typedef enum bit [1:0] {
  FaultLoad,
  FaultOutput,
  FaultRecord,
  FaultFetch
} ppl_tb_target_e;

typedef enum bit [1:0] {
  ProfileIdeal,
  ProfileBusy,
  ProfilePerformance
} ppl_tb_profile_e;

// timing of the memory slave, drawn once per test phase
class ppl_tb_mem_policy;
  rand ppl_tb_profile_e profile;
  rand bit [7:0] latency_min;
  rand bit [7:0] latency_max;
  rand bit [6:0] ar_ready_pct;
  rand bit [6:0] aw_ready_pct;
  rand bit [6:0] w_ready_pct;
  rand bit [6:0] r_valid_pct;
  rand bit [6:0] b_valid_pct;
  rand bit [6:0] b_delay_min;
  rand bit [6:0] b_delay_max;

  constraint c_profiles {
    profile == ProfileIdeal -> latency_min == 1 && latency_max == 1 && b_delay_max == 0;
    profile == ProfileBusy ->
    latency_min inside {[1 : 8]} &&
        latency_max inside {[latency_min : latency_min + 60]} && b_delay_max <= 20;
    profile == ProfilePerformance -> latency_min == 100 && latency_max == 100 && b_delay_max == 99;
    profile == ProfilePerformance -> b_delay_min == 99;
    profile != ProfilePerformance -> b_delay_min == 0;
    profile != ProfileBusy -> ar_ready_pct == 100 && aw_ready_pct == 100 && w_ready_pct == 100;
    profile != ProfileBusy -> r_valid_pct == 100 && b_valid_pct == 100;
    profile == ProfileBusy -> ar_ready_pct inside {[20 : 100]} && aw_ready_pct inside {[20 : 100]};
    profile == ProfileBusy -> w_ready_pct inside {[20 : 100]} && r_valid_pct inside {[20 : 100]};
    profile == ProfileBusy -> b_valid_pct inside {[20 : 100]};
  }
  // soft for the solver path, as in the job item
  constraint c_direct_solve {soft latency_max != 0;}
endclass

// One error response. A drawn fault picks its target, response and unit (input or output
// sample, record slot or descriptor beat) from the job and rings it is aimed at.
class ppl_tb_fault;
  rand ppl_tb_target_e target;
  rand logic [1:0] resp;
  rand bit [15:0] unit;
  rand int beat;
  bit on_write;
  longint unsigned low;
  longint unsigned high;
  int unsigned skip;
  int unsigned count = 1;
  int unsigned fired;

  ppl_tb_job job;
  int unsigned points = 1;
  longint unsigned dring_base;
  longint unsigned cring_base;
  int unsigned dring_slots = 1;
  int unsigned cring_slots = 1;

  constraint c_resp {resp inside {RespSlvErr, RespDecErr};}
  constraint c_unit {
    target inside {FaultLoad, FaultOutput} -> unit < points;
    target == FaultRecord -> unit < cring_slots;
    target == FaultFetch -> unit < 2 * dring_slots;
  }
  constraint c_whole_burst {beat == -1;}
  constraint c_beat {beat inside {[-1 : 15]};}
  // soft for the solver path, as in the job item
  constraint c_direct_solve {soft unit != 16'hFFFF;}

  function new(bit on_write = 0, longint unsigned low = 0, longint unsigned high = 0);
    this.on_write = on_write;
    this.low = low;
    this.high = high;
    resp = RespSlvErr;
    beat = -1;
  endfunction

  // the beat that carries the chosen sample, record or descriptor
  function void post_randomize();
    longint unsigned addr;
    case (target)
      FaultLoad: addr = job.src_sample_addr(unit);
      FaultOutput: addr = job.dst_sample_addr(unit);
      FaultRecord: addr = cring_base + 16 * longint'(unit);
      default: addr = dring_base + 16 * longint'(unit);
    endcase
    on_write = target inside {FaultOutput, FaultRecord};
    low = addr & ~longint'(15);
    high = low + 16;
  endfunction

  function bit live();
    return fired < count;
  endfunction
endclass

class ppl_tb_burst;
  longint unsigned addr;
  int unsigned len;
  int unsigned beat;
  longint unsigned due;
  logic [1:0] resp[$];
  logic [DataWidth-1:0] data[$];
  logic [StrobeWidth-1:0] strb[$];

  function longint unsigned beat_addr(int unsigned k);
    return addr + longint'(k) * 16;
  endfunction
endclass

class ppl_tb_mem;
  virtual ppl_tb_if vif;
  ppl_tb_scoreboard sb;
  ppl_tb_mem_policy policy;

  // storage, and every write the master offered, failed or not
  bit [31:0] words[longint unsigned];
  bit [31:0] offered_data[longint unsigned];
  int unsigned offered_count[longint unsigned];

  // offers that the scoreboard gave to a job as one of its own output samples
  int unsigned claimed_count[longint unsigned];

  // timing
  int unsigned latency_min = 1;
  int unsigned latency_max = 1;
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned b_delay_min = 0;
  int unsigned b_delay_max = 0;

  ppl_tb_fault faults[$];

  // channel state
  ppl_tb_burst reads[$];
  ppl_tb_burst writes[$];
  ppl_tb_burst responses[$];
  ppl_tb_burst early_w;
  int unsigned aw_count;
  int unsigned w_burst_count;
  bit r_held;
  bit b_held;
  axi_rsp_t drive;

  // last sample
  bit sampled_live;
  bit was_in_reset = 1;
  axi_req_t req;
  axi_req_t previous_req;
  axi_rsp_t rsp;
  bit ar_fire;
  bit aw_fire;
  bit w_fire;
  bit r_fire;
  bit b_fire;
  longint unsigned ar_presented;

  bit trace;

  // statistics
  int unsigned max_reads_seen;
  int unsigned max_writes_seen;
  int unsigned reads_issued;
  int unsigned writes_issued;
  int unsigned read_errors_sent;
  int unsigned write_errors_sent;

  function new(virtual ppl_tb_if vif, longint unsigned seed);
    this.vif = vif;
    policy   = new();
    policy.srandom(int'(seed));
    drive = '0;
    trace = $test$plusargs("TRACE");
  endfunction

  // backdoor
  function bit [31:0] read_word(longint unsigned addr);
    longint unsigned key = addr >> 2;
    if (words.exists(key)) return words[key];
    return 32'hBAD0_0000 | 32'(key & 'hFFFF);
  endfunction

  function void write_word(longint unsigned addr, bit [31:0] data);
    words[addr>>2] = data;
  endfunction

  function void fill(longint unsigned addr, int unsigned count, bit [31:0] data);
    for (int unsigned k = 0; k < count; k++) write_word(addr + 4 * k, data);
  endfunction

  // a new job reusing an output span starts with no writes on record
  function void forget_offers(longint unsigned addr, int unsigned count);
    for (int unsigned k = 0; k < count; k++) begin
      longint unsigned key = (addr >> 2) + k;
      offered_data.delete(key);
      offered_count.delete(key);
      claimed_count.delete(key);
    end
  endfunction

  function int unsigned offered(longint unsigned addr);
    longint unsigned key = addr >> 2;
    return offered_count.exists(key) ? offered_count[key] : 0;
  endfunction

  function int unsigned claimed(longint unsigned addr);
    longint unsigned key = addr >> 2;
    return claimed_count.exists(key) ? claimed_count[key] : 0;
  endfunction

  function void claim(longint unsigned addr);
    claimed_count[addr>>2] = claimed(addr) + 1;
  endfunction

  function int unsigned read_outstanding();
    return reads.size();
  endfunction

  function int unsigned write_outstanding();
    return writes.size() + responses.size();
  endfunction

  function void apply(ppl_tb_mem_policy drawn);
    latency_min  = drawn.latency_min;
    latency_max  = drawn.latency_max;
    ar_ready_pct = drawn.ar_ready_pct;
    aw_ready_pct = drawn.aw_ready_pct;
    w_ready_pct  = drawn.w_ready_pct;
    r_valid_pct  = drawn.r_valid_pct;
    b_valid_pct  = drawn.b_valid_pct;
    b_delay_min  = drawn.b_delay_min;
    b_delay_max  = drawn.b_delay_max;
  endfunction

  function void draw(ppl_tb_profile_e wanted);
    if (!policy.randomize() with {profile == wanted;}) begin
      ppl_tb_log::error("randomize() found no memory timing");
      $fatal(1, "randomize() found no memory timing");
    end
    apply(policy);
  endfunction

  // the B of a burst comes 100 cycles after its last W beat, like a read's data
  function void set_performance();
    draw(ProfilePerformance);
  endfunction

  // the knob is only a seed for the policy, so that a test's phases draw in its own order
  function void set_random(ppl_tb_rand knob = null);
    if (knob != null) policy.srandom(int'(knob.next()));
    draw(ProfileBusy);
  endfunction

  function void add_fault(ppl_tb_fault fault);
    faults.push_back(fault);
  endfunction

  function void clear_state();
    reads.delete();
    writes.delete();
    responses.delete();
    early_w = null;
    aw_count = 0;
    w_burst_count = 0;
    r_held = 0;
    b_held = 0;
    drive = '0;
  endfunction

  task run();
    forever begin
      @(posedge vif.clk);
      #(DriveSkew);
      if (!vif.rst_n) begin
        if (!was_in_reset && sb != null) sb.on_reset();
        was_in_reset = 1;
        clear_state();
      end else begin
        was_in_reset = 0;
        if (sampled_live) commit(vif.cycle);
        drive_next(vif.cycle);
      end
      vif.axi_rsp_drive = drive;
      @(negedge vif.clk);
      sample ();
    end
  endtask

  function void sample ();
    previous_req = req;
    req = vif.axi_req;
    rsp = vif.axi_rsp;
    if (!vif.rst_n) begin
      if (req.aw_valid || req.w_valid || req.ar_valid || req.b_ready || req.r_ready)
        ppl_tb_log::error("axi: master valid or ready high during reset");
      sampled_live = 0;
      req = '0;
      return;
    end

    // master must hold an offer until it is taken
    if (sampled_live) begin
      if (previous_req.ar_valid && !ar_fire && (!req.ar_valid || req.ar != previous_req.ar))
        ppl_tb_log::error("axi: AR dropped or changed before ARREADY");
      if (previous_req.aw_valid && !aw_fire && (!req.aw_valid || req.aw != previous_req.aw))
        ppl_tb_log::error("axi: AW dropped or changed before AWREADY");
      if (previous_req.w_valid && !w_fire && (!req.w_valid || req.w != previous_req.w))
        ppl_tb_log::error("axi: W dropped or changed before WREADY");
    end

    // cycle a burst first appears on AR, counted like the commit that accepts it
    if (req.ar_valid && !(previous_req.ar_valid && !ar_fire)) ar_presented = vif.cycle + 1;

    ar_fire = req.ar_valid && rsp.ar_ready;
    aw_fire = req.aw_valid && rsp.aw_ready;
    w_fire = req.w_valid && rsp.w_ready;
    r_fire = rsp.r_valid && req.r_ready;
    b_fire = rsp.b_valid && req.b_ready;
    sampled_live = 1;

    if (req.w_valid && w_burst_count >= aw_count + (req.aw_valid ? 1 : 0))
      ppl_tb_log::error("axi: W beat offered before its AW");
  endfunction

  function void check_ax(axi_ax_t ax, string channel);
    if (ax.id != 0) ppl_tb_log::error($sformatf("axi: %s id %0d", channel, ax.id));
    if (ax.size != BeatSize) ppl_tb_log::error($sformatf("axi: %s size %0d", channel, ax.size));
    if (ax.burst != BurstIncr)
      ppl_tb_log::error($sformatf("axi: %s burst type %0d", channel, ax.burst));
    if (ax.len > 15) ppl_tb_log::error($sformatf("axi: %s len %0d", channel, ax.len));
    if (ax.lock != 0 || ax.prot != 0 || ax.qos != 0 || ax.cache != 4'b0011)
      ppl_tb_log::error($sformatf(
                        "axi: %s attributes lock %0d cache %0d prot %0d qos %0d",
                        channel,
                        int'(ax.lock),
                        int'(ax.cache),
                        int'(ax.prot),
                        int'(ax.qos)
                        ));
    if (ax.addr[3:0] != 0)
      ppl_tb_log::error($sformatf("axi: %s address 0x%010h not 16-byte aligned", channel, ax.addr));
    if (int'(ax.addr[7:0]) + (int'(ax.len) + 1) * 16 > 256)
      ppl_tb_log::error(
          $sformatf("axi: %s burst at 0x%010h len %0d crosses 256 bytes", channel, ax.addr, ax.len
          ));
  endfunction

  function void match_faults(ppl_tb_burst burst, bit on_write);
    foreach (faults[f]) begin
      ppl_tb_fault fault = faults[f];
      bit hit = 0;
      if (fault.on_write != on_write || !fault.live()) continue;
      for (int unsigned k = 0; k <= burst.len; k++)
      if (burst.beat_addr(k) >= fault.low && burst.beat_addr(k) < fault.high) hit = 1;
      if (!hit) continue;
      if (fault.skip > 0) begin
        fault.skip--;
        continue;
      end
      if (on_write) begin
        burst.resp[0] = fault.resp;
        fault.fired++;
      end else begin
        bit marked = 0;
        for (int unsigned k = 0; k <= burst.len; k++) begin
          bit in_range = burst.beat_addr(k) >= fault.low && burst.beat_addr(k) < fault.high;
          if ((fault.beat < 0 && in_range) || fault.beat == int'(k)) begin
            burst.resp[k] = fault.resp;
            marked = 1;
          end
        end
        if (marked) fault.fired++;
      end
    end
  endfunction

  function void commit(longint unsigned cycle);
    if (ar_fire) begin
      ppl_tb_burst burst = new();
      check_ax(req.ar, "AR");
      burst.addr = req.ar.addr;
      burst.len  = req.ar.len;
      burst.due  = cycle + $urandom_range(latency_max, latency_min);
      for (int unsigned k = 0; k <= burst.len; k++) burst.resp.push_back(RespOkay);
      match_faults(burst, 0);
      reads.push_back(burst);
      reads_issued++;
      if (trace) $display("%0d AR 0x%010h len %0d", cycle, burst.addr, burst.len);
      if (reads.size() > DefaultCfg.max_reads)
        ppl_tb_log::error($sformatf("axi: %0d read bursts outstanding", reads.size()));
      if (reads.size() > max_reads_seen) max_reads_seen = reads.size();
      if (sb != null) sb.on_ar(burst.addr, burst.len, cycle, ar_presented);
    end

    if (r_fire) begin
      ppl_tb_burst burst = reads[0];
      if (sb != null) sb.on_r(burst.beat_addr(burst.beat), rsp.r.resp, cycle);
      if (trace)
        $display(
            "%0d R  0x%010h resp %0d last %0d",
            cycle,
            burst.beat_addr(
                burst.beat
            ),
            rsp.r.resp,
            rsp.r.last
        );
      if (rsp.r.resp != RespOkay) read_errors_sent++;
      r_held = 0;
      burst.beat++;
      if (burst.beat > burst.len) void'(reads.pop_front());
    end

    if (aw_fire) begin
      ppl_tb_burst burst = new();
      check_ax(req.aw, "AW");
      burst.addr = req.aw.addr;
      burst.len  = req.aw.len;
      burst.resp.push_back(RespOkay);
      match_faults(burst, 1);
      if (early_w != null) begin
        burst.data = early_w.data;
        burst.strb = early_w.strb;
        early_w = null;
      end
      writes.push_back(burst);
      if (trace) $display("%0d AW 0x%010h len %0d", cycle, burst.addr, burst.len);
      aw_count++;
      writes_issued++;
      if (write_outstanding() > DefaultCfg.max_writes)
        ppl_tb_log::error($sformatf("axi: %0d write bursts outstanding", write_outstanding()));
      if (write_outstanding() > max_writes_seen) max_writes_seen = write_outstanding();
      if (sb != null) sb.on_aw(burst.addr, burst.len, cycle);
    end

    if (w_fire) take_w(cycle);
    if (w_fire && trace)
      $display("%0d W  %032h strb %04h last %0d", cycle, req.w.data, req.w.strb, req.w.last);

    // bursts whose data is complete move to the response queue in AW order
    while (writes.size() > 0 && writes[0].data.size() == writes[0].len + 1) begin
      ppl_tb_burst burst = writes.pop_front();
      store(burst);
      burst.due = cycle + $urandom_range(b_delay_max, b_delay_min) + 1;
      responses.push_back(burst);
    end

    if (b_fire) begin
      ppl_tb_burst burst = responses.pop_front();
      b_held = 0;
      if (rsp.b.resp != RespOkay) write_errors_sent++;
      if (sb != null) sb.on_b(burst.addr, burst.len, rsp.b.resp, cycle);
      if (trace) $display("%0d B  0x%010h resp %0d", cycle, burst.addr, rsp.b.resp);
    end
  endfunction

  function void take_w(longint unsigned cycle);
    ppl_tb_burst burst = null;
    foreach (writes[k]) begin
      if (writes[k].data.size() < writes[k].len + 1) begin
        burst = writes[k];
        break;
      end
    end
    if (burst == null) begin
      // beats ahead of AWREADY for an AW that is already offered
      if (early_w == null) early_w = new();
      early_w.data.push_back(req.w.data);
      early_w.strb.push_back(req.w.strb);
      if (req.w.last) begin
        if (early_w.data.size() != int'(req.aw.len) + 1)
          ppl_tb_log::error(
              $sformatf("axi: WLAST after %0d beats, AWLEN %0d", early_w.data.size(), req.aw.len));
        w_burst_count++;
      end else if (early_w.data.size() > int'(req.aw.len)) begin
        ppl_tb_log::error("axi: WLAST missing");
      end
      return;
    end
    burst.data.push_back(req.w.data);
    burst.strb.push_back(req.w.strb);
    if (req.w.last != (burst.data.size() == burst.len + 1))
      ppl_tb_log::error($sformatf(
                        "axi: WLAST %0d on beat %0d of a %0d-beat burst at 0x%010h",
                        req.w.last,
                        burst.data.size() - 1,
                        burst.len + 1,
                        burst.addr
                        ));
    if (req.w.last) w_burst_count++;
  endfunction

  function void store(ppl_tb_burst burst);
    if (sb != null) sb.on_data(burst.addr, burst.len, burst.strb, burst.data);
    for (int unsigned beat = 0; beat <= burst.len; beat++) begin
      for (int unsigned lane = 0; lane < 4; lane++) begin
        longint unsigned addr = burst.beat_addr(beat) + 4 * lane;
        longint unsigned key = addr >> 2;
        bit [3:0] mask = burst.strb[beat][4*lane+:4];
        bit [31:0] value = burst.data[beat][32*lane+:32];
        bit [31:0] merged = read_word(addr);
        if (mask == 0) continue;
        for (int b = 0; b < 4; b++) if (mask[b]) merged[8*b+:8] = value[8*b+:8];
        offered_data[key]  = merged;
        offered_count[key] = offered(addr) + 1;
        if (burst.resp[0] == RespOkay) words[key] = merged;
      end
    end
  endfunction

  function void drive_next(longint unsigned cycle);
    drive.ar_ready = ppl_tb_chance(ar_ready_pct);
    drive.aw_ready = ppl_tb_chance(aw_ready_pct);
    drive.w_ready  = ppl_tb_chance(w_ready_pct);

    if (!r_held) begin
      drive.r_valid = 0;
      if (reads.size() > 0 && cycle + 1 >= reads[0].due && ppl_tb_chance(r_valid_pct)) begin
        ppl_tb_burst burst = reads[0];
        longint unsigned addr = burst.beat_addr(burst.beat);
        for (int lane = 0; lane < 4; lane++) drive.r.data[32*lane+:32] = read_word(addr + 4 * lane);
        drive.r.id = 0;
        drive.r.resp = burst.resp[burst.beat];
        drive.r.last = burst.beat == burst.len;
        drive.r_valid = 1;
        r_held = 1;
      end
    end

    if (!b_held) begin
      drive.b_valid = 0;
      if (responses.size() > 0 && cycle + 1 >= responses[0].due && ppl_tb_chance(b_valid_pct)) begin
        drive.b.id = 0;
        drive.b.resp = responses[0].resp[0];
        drive.b_valid = 1;
        b_held = 1;
      end
    end
  endfunction
endclass
