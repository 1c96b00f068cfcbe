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

  // one client transfer and the bus beats the specification gives it
  class dma_transfer;
    int id;
    bit write;
    int client;
    addr_t addr;
    int beats;
    int stride;
    int samples;
    logic [3:0] tag;
    bit early_data;

    // bus beats in address order, and the beat and lane of every sample
    addr_t bus_addr[$];
    int sample_beat[];
    int sample_lane[];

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
    int covered;
    int delivered;
    bit error_seen;
    bit r_error_seen;
    longint unsigned r_error_cycle;
    int r_error_beat;
    int r_beats_seen;
    longint unsigned present_cycle;
    longint unsigned first_data_cycle;
    longint unsigned last_data_cycle;
    longint unsigned done_cycle;
    int worst_gap;

    // write payload and responses
    data_t wdata[];
    strb_t wstrb[];
    int w_sent;
    int w_bus_sent;
    longint unsigned w_last_cycle;
    int b_seen;
    bit b_error;

    function new(int id, bit write, int client, addr_t addr, int beats, int stride,
                 logic [3:0] tag);
      this.id = id;
      this.write = write;
      this.client = client;
      this.addr = addr;
      this.beats = beats;
      this.stride = stride;
      this.samples = 4 * beats;
      this.tag = tag;
      sample_beat = new[samples];
      sample_lane = new[samples];

      // sample n is the word at addr + 4 * n * stride
      for (int n = 0; n < samples; n++) begin
        addr_t word = addr + addr_t'(4 * longint'(n) * longint'(stride));
        addr_t beat = {word[39:4], 4'h0};
        sample_lane[n] = int'(word[3:2]);
        if (stride <= 4) begin
          while (bus_addr.size() == 0 || bus_addr[$] < beat) begin
            bus_addr.push_back((bus_addr.size() == 0) ? addr : bus_addr[$] + BeatBytes);
          end
        end else begin
          bus_addr.push_back(beat);
        end
        sample_beat[n] = bus_addr.size() - 1;
      end

      // span beats in bursts of up to 16 within 256 bytes, else one burst per sample
      if (stride <= 4) begin
        int k = 0;
        while (k < bus_addr.size()) begin
          int room = (PageBytes - int'(bus_addr[k][7:0])) / BeatBytes;
          int left = bus_addr.size() - k;
          int count = (left < room) ? left : room;
          burst_addr.push_back(bus_addr[k]);
          burst_beats.push_back(count);
          k += count;
        end
      end else begin
        foreach (bus_addr[k]) begin
          burst_addr.push_back(bus_addr[k]);
          burst_beats.push_back(1);
        end
      end

      if (write) begin
        wdata = new[beats];
        wstrb = new[beats];
        for (int i = 0; i < beats; i++) begin
          wdata[i] = {$urandom, $urandom, $urandom, $urandom};
          if (stride == 1 && $urandom_range(99) >= 70) begin
            wstrb[i] = strb_t'($urandom);
            if (wstrb[i] == '0) wstrb[i] = 16'h0001;
          end else begin
            wstrb[i] = '1;
          end
        end
      end
    endfunction

    function automatic int span_bytes();
      return int'(bus_addr[$] - addr) + BeatBytes;
    endfunction

    function automatic logic [31:0] sample_data(int n);
      return wdata[n/4][32*(n%4)+:32];
    endfunction

    function automatic logic [3:0] sample_strb(int n);
      return wstrb[n/4][4*(n%4)+:4];
    endfunction

    // the sample in a lane of a bus beat, or -1
    function automatic int sample_at(int bus_beat, int lane);
      longint word = (longint'(bus_addr[bus_beat] - addr) >> 2) + longint'(lane);
      if (word % longint'(stride) != 0) return -1;
      if (word / longint'(stride) >= longint'(samples)) return -1;
      return int'(word / longint'(stride));
    endfunction

    // bus beats presented on AR so far decide which samples can arrive
    function automatic void advance_covered();
      while (covered < samples && sample_beat[covered] < beats_issued) covered++;
    endfunction

    function automatic int burst_of(int bus_beat);
      int end_beat = 0;
      foreach (burst_beats[k]) begin
        end_beat += burst_beats[k];
        if (bus_beat < end_beat) return k;
      end
      return -1;
    endfunction

    function automatic bit expected_b_error();
      foreach (burst_addr[k]) if (write_resp(burst_addr[k]) [1]) return 1;
      return 0;
    endfunction
  endclass

endpackage
