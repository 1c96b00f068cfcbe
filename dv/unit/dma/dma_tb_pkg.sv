package dma_tb_pkg;

  localparam int unsigned BeatBytes = 16;
  localparam int unsigned PageBytes = 256;
  localparam int unsigned WindowShift = 20;
  localparam int unsigned MaxOutstanding = 8;

  typedef logic [39:0] addr_t;
  typedef logic [127:0] data_t;
  typedef logic [15:0] strb_t;

  // results
  int unsigned passed = 0;
  int unsigned failed = 0;
  longint unsigned cycle = 0;

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL cycle %0d: %s", cycle, what);
    end
  endfunction

  // memory model knobs, percentages per cycle
  int unsigned ar_ready_pct = 100;
  int unsigned aw_ready_pct = 100;
  int unsigned w_ready_pct = 100;
  int unsigned r_valid_pct = 100;
  int unsigned b_valid_pct = 100;
  int unsigned latency_min = 100;
  int unsigned latency_max = 100;
  int unsigned r_error_permille = 0;
  int unsigned b_error_permille = 0;
  longint unsigned error_seed = 64'h5eed_0001;
  bit forced_r_error[addr_t];
  bit forced_b_error[addr_t];
  bit ar_stall = 0;
  addr_t ar_stall_addr = '0;

  // written words, untouched memory reads as the pattern
  data_t memory[addr_t];

  function automatic longint unsigned mix(longint unsigned value);
    longint unsigned z = value + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  function automatic data_t pattern(addr_t addr);
    longint unsigned low = mix({24'h0, addr});
    longint unsigned high = mix(low ^ 64'h0123_4567_89ab_cdef);
    return {high, low};
  endfunction

  function automatic data_t memory_word(addr_t addr);
    if (memory.exists(addr)) return memory[addr];
    return pattern(addr);
  endfunction

  function automatic data_t merge(data_t old, data_t data, strb_t strb);
    data_t result = old;
    for (int b = 0; b < 16; b++) begin
      if (strb[b]) result[8*b+:8] = data[8*b+:8];
    end
    return result;
  endfunction

  // SLVERR or DECERR on a fixed choice of beats and bursts
  function automatic logic [1:0] read_resp(addr_t addr);
    longint unsigned hash = mix({24'h0, addr} ^ error_seed);
    if (forced_r_error.exists(addr) || (hash % 1000 < 64'(r_error_permille))) begin
      return hash[40] ? 2'b11 : 2'b10;
    end
    return 2'b00;
  endfunction

  function automatic logic [1:0] write_resp(addr_t addr);
    longint unsigned hash = mix({24'h0, addr} ^ ~error_seed);
    if (forced_b_error.exists(addr) || (hash % 1000 < 64'(b_error_permille))) begin
      return hash[40] ? 2'b11 : 2'b10;
    end
    return 2'b00;
  endfunction

  class dma_transfer;
    int id;
    bit write;
    int client;
    addr_t addr;
    int beats;
    logic [3:0] tag;
    bit early_data;

    // bursts the specification asks for
    addr_t burst_addr[$];
    int burst_beats[$];

    // progress
    bit accepted;
    bit finished;
    bit abandoned;
    longint unsigned accept_cycle;
    int bursts_issued;
    int beats_issued;
    int delivered;
    bit error_seen;
    int error_beat;
    longint unsigned present_cycle;
    longint unsigned first_data_cycle;
    longint unsigned last_data_cycle;
    longint unsigned done_cycle;

    // write payload and responses
    data_t wdata[];
    strb_t wstrb[];
    int w_sent;
    longint unsigned w_last_cycle;
    int b_seen;
    bit b_error;

    function new(int id, bit write, int client, addr_t addr, int beats, logic [3:0] tag);
      addr_t start = addr;
      int left = beats;
      this.id = id;
      this.write = write;
      this.client = client;
      this.addr = addr;
      this.beats = beats;
      this.tag = tag;
      while (left > 0) begin
        int room = (PageBytes - int'(start[7:0])) / BeatBytes;
        int count = (left < room) ? left : room;
        burst_addr.push_back(start);
        burst_beats.push_back(count);
        start += addr_t'(count * BeatBytes);
        left -= count;
      end
      if (write) begin
        wdata = new[beats];
        wstrb = new[beats];
        for (int i = 0; i < beats; i++) begin
          wdata[i] = {$urandom, $urandom, $urandom, $urandom};
          wstrb[i] = ($urandom_range(99) < 70) ? '1 : strb_t'($urandom);
        end
      end
    endfunction

    function automatic int burst_of(int beat);
      int end_beat = 0;
      foreach (burst_beats[k]) begin
        end_beat += burst_beats[k];
        if (beat < end_beat) return k;
      end
      return -1;
    endfunction

    function automatic bit expected_b_error();
      foreach (burst_addr[k]) if (write_resp(burst_addr[k]) [1]) return 1;
      return 0;
    endfunction
  endclass

endpackage
