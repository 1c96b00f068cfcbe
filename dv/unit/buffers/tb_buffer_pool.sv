`timescale 1ns / 1ps

module tb_buffer_pool
  import ppl_pkg::*;
#(
    parameter int Depth = BankDepth
);

  localparam int NumPorts = 4;
  localparam int WatchdogCycles = 100000;
  localparam int RandomCycles = 20000;
  localparam int ResetTrafficCycles = 3000;

  // planned counts: three known lanes read a cycle of random traffic, and the five comparisons
  // of every traffic cycle on top of the reads
  localparam int ReadsPlanned = 3 * (RandomCycles + ResetTrafficCycles);
  localparam int ComparisonsPlanned = 5 * (RandomCycles + ResetTrafficCycles) + ReadsPlanned;
  localparam int ScenariosPlanned = 6;

  // port order in the testbench
  localparam int LoadWrite = 0;
  localparam int ComputeRead = 1;
  localparam int ComputeWrite = 2;
  localparam int DrainRead = 3;
  localparam int PickOwned = -2;

  typedef enum {
    StimIdle,
    StimCommands,
    StimRandom
  } stim_e;

  typedef struct {
    bit load_claim;
    bit dst_claim;
    bit head_has_dst;
    int load_release;
    int drain_release;
    ppl_port_t ports[NumPorts];
  } command_t;

  typedef struct {
    longint cycle;
    logic [NumLanes-1:0] valid;
    logic [NumLanes-1:0] known;
    ppl_word_t data[NumLanes];
  } expect_t;

  logic clk_i = 1'b0;
  logic rst_ni = 1'b0;

  always #5 clk_i = ~clk_i;

  logic                         load_claim_valid;
  logic                         load_claim_ready;
  logic       [BufferWidth-1:0] load_claim_buffer;
  logic                         dst_claim_valid;
  logic                         dst_claim_ready;
  logic       [BufferWidth-1:0] dst_claim_buffer;
  logic                         head_has_dst;
  logic                         load_release_valid;
  logic       [BufferWidth-1:0] load_release_buffer;
  logic                         drain_release_valid;
  logic       [BufferWidth-1:0] drain_release_buffer;
  logic       [ NumBuffers-1:0] free;
  ppl_port_t                    ports                [NumPorts];
  ppl_rdata_t                   compute_rdata;
  ppl_rdata_t                   drain_rdata;

  ppl_buffer_pool #(
      .Depth(Depth)
  ) dut (
      .clk_i                 (clk_i),
      .rst_ni                (rst_ni),
      .load_claim_valid_i    (load_claim_valid),
      .load_claim_ready_o    (load_claim_ready),
      .load_claim_buffer_o   (load_claim_buffer),
      .dst_claim_valid_i     (dst_claim_valid),
      .dst_claim_ready_o     (dst_claim_ready),
      .dst_claim_buffer_o    (dst_claim_buffer),
      .head_has_dst_i        (head_has_dst),
      .load_release_valid_i  (load_release_valid),
      .load_release_buffer_i (load_release_buffer),
      .drain_release_valid_i (drain_release_valid),
      .drain_release_buffer_i(drain_release_buffer),
      .free_o                (free),
      .load_write_i          (ports[LoadWrite]),
      .compute_read_i        (ports[ComputeRead]),
      .compute_rdata_o       (compute_rdata),
      .compute_write_i       (ports[ComputeWrite]),
      .drain_read_i          (ports[DrainRead]),
      .drain_rdata_o         (drain_rdata)
  );

  // models
  ppl_word_t mem[NumBuffers][NumBanks][Depth];
  bit written[NumBuffers][NumBanks][Depth];
  bit owned[NumBuffers];
  expect_t expected[2][$];
  command_t commands[$];

  stim_e stim = StimIdle;
  int density = 80;
  bit reset_request = 1'b0;
  int reset_cycles = 0;
  bit load_pending = 1'b0;
  bit dst_pending = 1'b0;

  longint cycle = 0;
  int errors = 0;
  int passed = 0;
  int failed = 0;
  int reads_checked = 0;
  int comparisons = 0;
  int scenario_mark = 0;
  int load_grants = 0;
  int dst_grants = 0;
  int double_releases = 0;

  `include "buffers_tb_check.svh"

  function automatic int free_count();
    int count = 0;
    foreach (owned[b]) begin
      count += owned[b] ? 0 : 1;
    end
    return count;
  endfunction

  function automatic command_t idle_command();
    command_t c;
    c.load_claim = 1'b0;
    c.dst_claim = 1'b0;
    c.head_has_dst = 1'b0;
    c.load_release = -1;
    c.drain_release = -1;
    foreach (c.ports[p]) begin
      c.ports[p] = '0;
    end
    return c;
  endfunction

  // one port request on a buffer, lanes on distinct banks
  function automatic ppl_port_t make_request(int buffer, int lanes);
    ppl_port_t port = '0;
    int banks[NumBanks];
    foreach (banks[k]) begin
      banks[k] = k;
    end
    banks.shuffle();
    port.buffer = BufferWidth'(buffer);
    for (int i = 0; i < lanes; i++) begin
      int l = (i * 3 + $urandom_range(NumLanes - 1)) % NumLanes;
      while (port.lanes[l].valid) begin
        l = (l + 1) % NumLanes;
      end
      port.lanes[l].valid  = 1'b1;
      port.lanes[l].bank   = BankWidth'(banks[i]);
      port.lanes[l].offset = OffsetWidth'($urandom_range(Depth - 1));
      port.lanes[l].data   = ppl_word_t'({$urandom, $urandom});
    end
    return port;
  endfunction

  // the load and drain ports present lane k to bank k
  function automatic ppl_port_t in_bank_order(ppl_port_t port);
    ppl_port_t ordered = '0;
    ordered.buffer = port.buffer;
    foreach (port.lanes[l]) begin
      if (port.lanes[l].valid) begin
        ordered.lanes[port.lanes[l].bank] = port.lanes[l];
      end
    end
    return ordered;
  endfunction

  // random traffic on owned buffers, random claims, releases while buffers are short
  function automatic command_t random_command();
    command_t c = idle_command();
    int candidates[$];
    int ordering[NumPorts] = '{0, 1, 2, 3};
    foreach (owned[b]) begin
      if (owned[b]) begin
        candidates.push_back(b);
      end
    end
    candidates.shuffle();
    ordering.shuffle();
    foreach (ordering[i]) begin
      if (candidates.size() != 0 && $urandom_range(99) < density) begin
        c.ports[ordering[i]] = make_request(candidates.pop_front(), $urandom_range(1, NumLanes));
      end
    end
    if ($urandom_range(99) < 10) begin
      load_pending = 1'b1;
    end
    if ($urandom_range(99) < 5) begin
      dst_pending = 1'b1;
    end
    c.load_claim = load_pending;
    c.dst_claim = dst_pending;
    c.head_has_dst = 1'($urandom_range(1));
    if (free_count() <= 1 && $urandom_range(99) < 30) begin
      int owned_list[$];
      foreach (owned[b]) begin
        if (owned[b]) begin
          owned_list.push_back(b);
        end
      end
      owned_list.shuffle();
      if (owned_list.size() >= 1 && $urandom_range(1) == 1) begin
        c.load_release = owned_list[0];
      end
      if (owned_list.size() >= 2) begin
        c.drain_release = owned_list[1];
      end
    end
    return c;
  endfunction

  function automatic void drive(command_t c);
    bit taken[NumBuffers] = '{default: 1'b0};
    if (c.load_release == PickOwned || c.drain_release == PickOwned) begin
      foreach (owned[b]) begin
        if (owned[b] && !taken[b] && c.load_release == PickOwned) begin
          c.load_release = b;
          taken[b] = 1'b1;
        end else if (owned[b] && !taken[b] && c.drain_release == PickOwned) begin
          c.drain_release = b;
          taken[b] = 1'b1;
        end
      end
      if (c.load_release == PickOwned || c.drain_release == PickOwned) begin
        fail("release of a buffer that the testbench does not own");
      end
    end
    load_claim_valid = c.load_claim;
    dst_claim_valid = c.dst_claim;
    head_has_dst = c.head_has_dst;
    load_release_valid = c.load_release >= 0;
    load_release_buffer = BufferWidth'(c.load_release);
    drain_release_valid = c.drain_release >= 0;
    drain_release_buffer = BufferWidth'(c.drain_release);
    foreach (ports[p]) begin
      ports[p] = (p == LoadWrite || p == DrainRead) ? in_bank_order(c.ports[p]) : c.ports[p];
    end
  endfunction

  // registered outputs of the cycle that just ended
  function automatic void check_outputs();
    ppl_rdata_t rdata[2];
    logic [NumBuffers-1:0] model_free;
    rdata[0] = compute_rdata;
    rdata[1] = drain_rdata;
    for (int r = 0; r < 2; r++) begin
      expect_t e;
      e.valid = '0;
      e.known = '0;
      if (expected[r].size() != 0 && expected[r][0].cycle == cycle) begin
        e = expected[r].pop_front();
      end
      comparisons++;
      if (rdata[r].valid !== e.valid) begin
        fail($sformatf("read port %0d valid %b, expected %b", r, rdata[r].valid, e.valid));
      end
      for (int l = 0; l < NumLanes; l++) begin
        if (e.valid[l] && e.known[l]) begin
          reads_checked++;
          comparisons++;
          if (rdata[r].data[l] !== e.data[l]) begin
            fail($sformatf(
                 "read port %0d lane %0d data %h, expected %h", r, l, rdata[r].data[l], e.data[l]));
          end
        end
      end
    end
    foreach (owned[b]) begin
      model_free[b] = !owned[b];
    end
    comparisons++;
    if (free !== model_free) begin
      fail($sformatf("free %b, expected %b", free, model_free));
    end
  endfunction

  // what this cycle's reads must return, then this cycle's writes
  function automatic void apply_requests();
    int read_index[NumPorts] = '{-1, 0, -1, 1};
    for (int p = 0; p < NumPorts; p++) begin
      if (read_index[p] >= 0) begin
        expect_t e;
        e.cycle = cycle + PoolReadLatency;
        e.valid = '0;
        e.known = '0;
        for (int l = 0; l < NumLanes; l++) begin
          ppl_lane_t lane = ports[p].lanes[l];
          if (lane.valid) begin
            e.valid[l] = 1'b1;
            e.known[l] = written[ports[p].buffer][lane.bank][lane.offset];
            e.data[l]  = mem[ports[p].buffer][lane.bank][lane.offset];
          end
        end
        if (e.valid != '0) begin
          expected[read_index[p]].push_back(e);
        end
      end
    end
    for (int p = 0; p < NumPorts; p += 2) begin
      for (int l = 0; l < NumLanes; l++) begin
        ppl_lane_t lane = ports[p].lanes[l];
        if (lane.valid) begin
          mem[ports[p].buffer][lane.bank][lane.offset] = lane.data;
          written[ports[p].buffer][lane.bank][lane.offset] = 1'b1;
        end
      end
    end
  endfunction

  // the claim rule on this cycle's inputs, then the model update at the coming edge
  function automatic void check_claims();
    int count = free_count();
    bit dst_expected = count >= 1;
    bit dst_fire = dst_claim_valid && dst_expected;
    int after = count - (dst_fire ? 1 : 0);
    bit load_expected = (after >= 2) || (after >= 1 && head_has_dst);
    bit load_fire = load_claim_valid && load_claim_ready;
    comparisons += 2;
    if (dst_claim_ready !== dst_expected) begin
      fail($sformatf("dst ready %b with %0d free", dst_claim_ready, count));
    end
    if (load_claim_ready !== load_expected) begin
      fail($sformatf(
           "load ready %b with %0d free, dst %b, head_has_dst %b",
           load_claim_ready,
           count,
           dst_claim_valid,
           head_has_dst
           ));
    end
    if (dst_fire && owned[dst_claim_buffer]) begin
      fail($sformatf("dst claim of owned buffer %0d", dst_claim_buffer));
    end
    if (load_fire && (owned[load_claim_buffer] ||
                      (dst_fire && load_claim_buffer == dst_claim_buffer))) begin
      fail($sformatf("load claim of taken buffer %0d", load_claim_buffer));
    end
    load_pending = load_claim_valid && !load_fire;
    dst_pending  = dst_claim_valid && !dst_fire;
    if (dst_fire) begin
      owned[dst_claim_buffer] = 1'b1;
      dst_grants++;
    end
    if (load_fire) begin
      owned[load_claim_buffer] = 1'b1;
      load_grants++;
    end
    if (load_release_valid) begin
      owned[load_release_buffer] = 1'b0;
    end
    if (drain_release_valid) begin
      owned[drain_release_buffer] = 1'b0;
    end
    if (load_release_valid && drain_release_valid) begin
      double_releases++;
    end
  endfunction

  function automatic void clear_model();
    foreach (written[b, k, o]) begin
      written[b][k][o] = 1'b0;
    end
    foreach (owned[b]) begin
      owned[b] = 1'b0;
    end
    expected[0].delete();
    expected[1].delete();
    load_pending = 1'b0;
    dst_pending  = 1'b0;
  endfunction

  // cycle loop: outputs are checked at the falling edge, inputs change just after it
  initial begin
    command_t idle;
    idle = idle_command();
    drive(idle);
    clear_model();
    forever begin
      command_t c;
      @(negedge clk_i);
      cycle++;
      if (!rst_ni) begin
        clear_model();
        drive(idle);
        if (compute_rdata.valid != '0 || drain_rdata.valid != '0 || free !== '1) begin
          fail("outputs active during reset");
        end
        if (reset_cycles > 0) begin
          reset_cycles--;
        end else begin
          rst_ni = 1'b1;
        end
      end else begin
        check_outputs();
      end
      if (rst_ni) begin
        c = idle;
        if (stim == StimCommands && commands.size() != 0) begin
          c = commands.pop_front();
        end else if (stim == StimRandom) begin
          c = random_command();
        end
        c.load_claim = c.load_claim || load_pending;
        c.dst_claim  = c.dst_claim || dst_pending;
        drive(c);
        apply_requests();
        #1;
        check_claims();
        if (reset_request) begin
          #2;
          rst_ni = 1'b0;
          reset_request = 1'b0;
        end
      end
    end
  end

  task automatic run_commands();
    stim = StimCommands;
    wait (commands.size() == 0);
    repeat (PoolReadLatency + 2) @(negedge clk_i);
    stim = StimIdle;
  endtask

  task automatic push_claim(bit load, bit dst, bit head);
    command_t c = idle_command();
    c.load_claim = load;
    c.dst_claim = dst;
    c.head_has_dst = head;
    commands.push_back(c);
  endtask

  task automatic push_release(int load_buffer, int drain_buffer);
    command_t c = idle_command();
    c.load_release  = load_buffer;
    c.drain_release = drain_buffer;
    commands.push_back(c);
  endtask

  task automatic claim_all();
    repeat (NumBuffers) begin
      push_claim(1'b1, 1'b0, 1'b1);
    end
    run_commands();
  endtask

  // a scenario passes only on comparisons of its own
  task automatic scenario(string name, int start_errors);
    int made = comparisons - scenario_mark;
    scenario_mark = comparisons;
    if (errors == start_errors && made > 0) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d comparisons)", name, made);
    end
  endtask

  initial begin
    int start;
    reset_cycles = 2;
    wait (rst_ni);

    // reset state
    start = errors;
    repeat (3) @(negedge clk_i);
    comparisons++;
    if (free !== '1) begin
      fail("buffers not free after reset");
    end
    scenario("reset state", start);

    // claim rule, one case a cycle, a refused claim is held into the next cycle
    start = errors;
    push_claim(1'b1, 1'b0, 1'b0);
    push_claim(1'b1, 1'b0, 1'b0);
    push_claim(1'b1, 1'b0, 1'b0);
    push_claim(1'b1, 1'b0, 1'b0);
    push_claim(1'b1, 1'b0, 1'b1);
    push_claim(1'b1, 1'b1, 1'b1);
    push_claim(1'b1, 1'b1, 1'b1);
    commands[$].load_release  = PickOwned;
    commands[$].drain_release = PickOwned;
    push_claim(1'b1, 1'b1, 1'b0);
    push_claim(1'b1, 1'b0, 1'b0);
    push_claim(1'b1, 1'b1, 1'b0);
    push_claim(1'b1, 1'b0, 1'b1);
    commands[$].load_release  = PickOwned;
    commands[$].drain_release = PickOwned;
    push_claim(1'b1, 1'b1, 1'b1);
    push_release(PickOwned, PickOwned);
    push_claim(1'b0, 1'b1, 1'b0);
    push_claim(1'b1, 1'b0, 1'b1);
    run_commands();
    comparisons++;
    if (free !== '0) begin
      fail("buffers left free after the claim sequence");
    end
    scenario("claim rule", start);

    // releases from load and drain in one cycle
    start = errors;
    push_release(PickOwned, PickOwned);
    push_release(PickOwned, PickOwned);
    run_commands();
    comparisons++;
    if (free !== '1) begin
      fail($sformatf("free %b after four releases", free));
    end
    scenario("same-cycle releases", start);

    // write, read back one cycle later from another port, overwrite, read again
    start = errors;
    claim_all();
    begin
      command_t  c;
      ppl_port_t port;
      c = idle_command();
      port = make_request(2, NumLanes);
      c.ports[LoadWrite] = port;
      c.ports[DrainRead] = make_request(3, NumLanes);
      commands.push_back(c);
      c = idle_command();
      c.ports[ComputeRead] = port;
      commands.push_back(c);
      c = idle_command();
      c.ports[ComputeWrite] = port;
      foreach (c.ports[ComputeWrite].lanes[l]) begin
        c.ports[ComputeWrite].lanes[l].data = ppl_word_t'({$urandom, $urandom});
      end
      c.ports[DrainRead] = make_request(1, 4);
      commands.push_back(c);
      c = idle_command();
      c.ports[DrainRead] = port;
      commands.push_back(c);
    end
    run_commands();
    scenario("write then read", start);

    // random traffic on all four ports
    start = errors;
    density = 80;
    stim = StimRandom;
    repeat (RandomCycles) @(negedge clk_i);
    stim = StimIdle;
    repeat (PoolReadLatency + 2) @(negedge clk_i);
    scenario("random traffic", start);

    // reset in mid-traffic, claims in the first cycle after it, then traffic again
    start = errors;
    claim_all();
    density = 95;
    stim = StimRandom;
    repeat (150) @(negedge clk_i);
    reset_cycles  = 3;
    reset_request = 1'b1;
    wait (!rst_ni);
    stim = StimCommands;
    push_claim(1'b1, 1'b1, 1'b0);
    wait (rst_ni);
    wait (commands.size() == 0);
    @(negedge clk_i);
    comparisons++;
    if ($countones(free) != NumBuffers - 2) begin
      fail($sformatf("free %b after both claims in the first cycle", free));
    end
    stim = StimIdle;
    claim_all();
    stim = StimRandom;
    repeat (ResetTrafficCycles) @(negedge clk_i);
    stim = StimIdle;
    repeat (PoolReadLatency + 2) @(negedge clk_i);
    scenario("reset in mid-traffic", start);

    $display("%0d load grants, %0d dst grants, %0d double releases", load_grants, dst_grants,
             double_releases);
    $display(
        "pool: %0d scenarios closed (%0d planned), %0d reads checked (%0d planned), %0d comparisons made (%0d planned)",
        passed + failed, ScenariosPlanned, reads_checked, ReadsPlanned, comparisons,
        ComparisonsPlanned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
