module ppl_formal_load_peak
  import ppl_pkg::*;
  import ppl_formal_ref_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // free choices of the jobs
    input logic new_i,
    input logic inverse_i,

    // free choices of the sample reads, the buffer pool and compute
    input logic                   req_ready_i,
    input logic                   beat_go_i,
    input logic [  DataWidth-1:0] beat_data_i,
    input logic                   claim_ready_i,
    input logic [BufferWidth-1:0] claim_buffer_i,
    input logic                   loaded_ready_i
);

  localparam ppl_job_t Job = job_of(2, 1, 0);
  localparam ppl_plan_t Plan = ppl_plan_pkg::plan_of(Job);
  localparam int unsigned JobBeats = 12 / BeatSamples;
  localparam int unsigned Transfers = DefaultCfg.load_contexts;
  localparam int unsigned SlotWidth = 2;
  localparam int unsigned Slots = 1 << SlotWidth;
  localparam int unsigned AddrSeqShift = 8;
  localparam int unsigned AddrInverseBit = 4;

  typedef logic [SlotWidth-1:0] slot_t;

  // mag(v) of the arithmetic rules, over both components of the four words of a beat
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [PeakWidth-1:0] magnitude(logic signed [WordWidth-1:0] value);
    logic signed [WordWidth-1:0] folded;
    folded = value ^ (value >>> (WordWidth - 1));
    return folded[PeakWidth-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [PeakWidth-1:0] beat_peak(logic [DataWidth-1:0] data, logic inverse);
    logic [PeakWidth-1:0] peak;
    peak = '0;
    for (int j = 0; j < BeatSamples; j++) begin
      logic signed [SampleWidth-1:0] sample_i;
      logic signed [SampleWidth-1:0] sample_q;
      logic signed [  WordWidth-1:0] word_i;
      logic signed [  WordWidth-1:0] word_q;
      sample_i = data[j*2*SampleWidth+:SampleWidth];
      sample_q = data[j*2*SampleWidth+SampleWidth+:SampleWidth];
      word_i   = WordWidth'(sample_i);
      word_q   = WordWidth'(sample_q);
      if (inverse) begin
        word_q = -word_q;
      end
      peak = peak | magnitude(word_i) | magnitude(word_q);
    end
    return peak;
  endfunction

  // 12-point jobs whose source address carries the seq and the direction
  logic                        head_valid_q;
  ppl_planned_t                head_q;
  logic         [SeqWidth-1:0] seq_q;
  logic                        planned_ready;
  logic                        head_loads;

  assign head_loads = new_i && (!head_valid_q || planned_ready);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_valid_q <= 1'b0;
      seq_q        <= '0;
    end else begin
      if (planned_ready) begin
        head_valid_q <= 1'b0;
      end
      if (head_loads) begin
        head_valid_q <= 1'b1;
        seq_q        <= seq_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_loads) begin
      head_q <= '0;
      head_q.job <= Job;
      head_q.job.seq <= seq_q;
      head_q.job.inverse <= inverse_i;
      head_q.job.src_addr <= (AddrWidth'(seq_q) << AddrSeqShift) |
          (AddrWidth'(inverse_i) << AddrInverseBit);
      head_q.plan <= Plan;
    end
  end

  // design under test
  logic           load_req_valid;
  ppl_dma_req_t   load_req;
  logic           load_data_valid;
  logic           load_data_ready;
  ppl_dma_rdata_t load_data;
  logic           loaded_valid;
  ppl_loaded_t    loaded;

  /* verilator lint_off PINCONNECTEMPTY */
  ppl_load #(
      .Cfg(DefaultCfg)
  ) u_load (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .planned_valid_i (head_valid_q),
      .planned_ready_o (planned_ready),
      .planned_i       (head_q),
      .owed_seq_i      ('0),
      .rd_req_valid_o  (load_req_valid),
      .rd_req_ready_i  (req_ready_i),
      .rd_req_o        (load_req),
      .rd_data_valid_i (load_data_valid),
      .rd_data_ready_o (load_data_ready),
      .rd_data_i       (load_data),
      .claim_valid_o   (),
      .claim_ready_i   (claim_ready_i),
      .claim_buffer_i  (claim_buffer_i),
      .release_valid_o (),
      .release_buffer_o(),
      .write_o         (),
      .loaded_valid_o  (loaded_valid),
      .loaded_ready_i  (loaded_ready_i),
      .loaded_o        (loaded),
      .token_valid_o   (),
      .token_ready_i   (1'b1),
      .token_o         (),
      .busy_o          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // sample reads in request order, with the peak of the beats sent so far
  typedef struct packed {
    logic [DmaTagWidth-1:0]   tag;
    slot_t                    slot;
    logic                     inverse;
    logic [DmaBeatsWidth-1:0] beat;
    logic [PeakWidth-1:0]     peak;
  } transfer_t;

  transfer_t [Transfers-1:0] transfers_q;
  logic      [          1:0] count_q;
  logic                      req_take;
  logic                      beat_take;
  logic                      beat_last;
  logic                      transfer_end;
  logic      [PeakWidth-1:0] sent_peak;

  assign req_take = load_req_valid && req_ready_i;
  assign load_data_valid = count_q != '0 && beat_go_i;
  assign beat_take = load_data_valid && load_data_ready;
  assign beat_last = transfers_q[0].beat + 1'b1 == DmaBeatsWidth'(JobBeats);
  assign transfer_end = beat_take && beat_last;
  assign sent_peak = transfers_q[0].peak | beat_peak(beat_data_i, transfers_q[0].inverse);

  always_comb begin
    load_data      = '0;
    load_data.data = beat_data_i;
    load_data.last = beat_last;
    load_data.tag  = transfers_q[0].tag;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      transfers_q <= '0;
      count_q     <= '0;
    end else begin
      if (beat_take) begin
        transfers_q[0].beat <= transfers_q[0].beat + 1'b1;
        transfers_q[0].peak <= sent_peak;
      end
      if (transfer_end) begin
        transfers_q[0] <= transfers_q[1];
      end
      if (req_take) begin
        transfers_q[32'(count_q)-32'(transfer_end)] <= '{
            tag: load_req.tag,
            slot: slot_t'(load_req.addr >> AddrSeqShift),
            inverse: load_req.addr[AddrInverseBit],
            beat: '0,
            peak: '0
        };
      end
      count_q <= count_q + 2'(req_take) - 2'(transfer_end);
    end
  end

  // peak of every job whose beats have all been sent, by the low bits of its seq
  logic  [Slots-1:0]                sent_q;
  logic  [Slots-1:0][PeakWidth-1:0] expected_q;
  slot_t                            loaded_slot;
  logic                             loaded_take;
  logic                             peak_matches;

  assign loaded_slot  = slot_t'(loaded.job.seq);
  assign loaded_take  = loaded_valid && loaded_ready_i;
  assign peak_matches = sent_q[loaded_slot] && loaded.peak == expected_q[loaded_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      if (head_loads) begin
        sent_q[slot_t'(seq_q)] <= 1'b0;
      end
      if (transfer_end) begin
        sent_q[transfers_q[0].slot] <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (transfer_end) begin
      expected_q[transfers_q[0].slot] <= sent_peak;
    end
  end

  // at most one read outstanding per context
  logic transfers_kept;

  assign transfers_kept = count_q <= 2'(Transfers);

`ifdef FORMAL
  logic initialized = 1'b0;

  always_ff @(posedge clk_i) begin
    initialized <= 1'b1;
  end

  always_comb begin
    assume (rst_ni == initialized);
  end

  always_comb begin
    if (rst_ni) begin
      assert (transfers_kept);
      if (loaded_take) begin
        assert (peak_matches);
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      cover (loaded_take && loaded.peak != '0 && slot_t'(loaded.job.seq) == slot_t'(1));
    end
  end
`else
  int failures = 0;
  int jobs = 0;
  int inverse_jobs = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && loaded_take) begin
      jobs <= jobs + 1;
      inverse_jobs <= inverse_jobs + int'(loaded.job.inverse);
    end
  end

  a_transfers_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni) transfers_kept)
  else failures++;

  a_peak_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) loaded_take |-> peak_matches)
  else failures++;
`endif

endmodule
