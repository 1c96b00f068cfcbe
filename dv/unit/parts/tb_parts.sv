module tb_parts;
  timeunit 1ns; timeprecision 1ps;
  import ppl_pkg::*;

  localparam int Watchdog = 400000;
  localparam int PeakStages = 4;
  localparam int RangeGroups = 3000;
  localparam int RangeGroupsAfterReset = 2000;
  localparam int Shifts = 4000;
  localparam int PeakBeats = 4000;

  // Planned counts: the groups, requests and beats driven outside the run cut by a reset. The
  // passes and jobs that the stimulus closes in them are the plans of the ranges and peaks.
  localparam int GroupsPlanned = RangeGroups + RangeGroupsAfterReset;

  logic clk = 1'b0;
  logic rst_ni = 1'b0;
  int   passed;
  int   failed;
  int   cycle;

  bit   counted = 1'b1;
  int   groups_driven = 0;
  int   ranges_planned = 0;
  int   ranges_compared = 0;
  int   shifts_compared = 0;
  int   beats_driven = 0;
  int   peaks_planned = 0;
  int   peaks_compared = 0;

  always #1 clk = ~clk;

  // range tracker
  logic                      range_valid_in;
  logic       [NumLanes-1:0] range_lanes;
  ppl_word_t  [NumLanes-1:0] range_data;
  logic                      range_last;
  logic                      range_valid_out;
  ppl_range_t                range_out;

  ppl_bfp_range u_range (
      .clk_i        (clk),
      .rst_ni       (rst_ni),
      .valid_i      (range_valid_in),
      .lane_valid_i (range_lanes),
      .data_i       (range_data),
      .last_i       (range_last),
      .range_valid_o(range_valid_out),
      .range_o      (range_out)
  );

  // output shift choice
  logic                         shift_valid_in;
  ppl_range_t                   shift_range;
  logic                         shift_inverse;
  logic                         shift_valid_out;
  logic signed [ShiftWidth-1:0] shift_out;

  ppl_bfp_out_shift u_shift (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .valid_i  (shift_valid_in),
      .range_i  (shift_range),
      .inverse_i(shift_inverse),
      .valid_o  (shift_valid_out),
      .shift_o  (shift_out)
  );

  // drain peak
  logic                          peak_valid_in;
  logic                          peak_last;
  ppl_sample_t [BeatSamples-1:0] peak_samples;
  logic                          peak_done;
  logic        [   MagWidth-1:0] peak_out;

  ppl_drain_peak u_peak (
      .clk_i    (clk),
      .rst_ni   (rst_ni),
      .valid_i  (peak_valid_in),
      .last_i   (peak_last),
      .samples_i(peak_samples),
      .done_o   (peak_done),
      .peak_o   (peak_out)
  );

  task automatic check(input bit condition, input string what);
    if (condition) passed++;
    else begin
      failed++;
      if (failed <= 10) $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  function automatic longint rnd(input longint value, input int shift);
    longint quotient;
    longint remainder;
    longint half;
    if (shift <= 0) return value;
    quotient = value >>> shift;
    remainder = value - (quotient <<< shift);
    half = longint'(1) <<< (shift - 1);
    if (remainder > half) return quotient + 1;
    if (remainder < half) return quotient;
    return quotient + (quotient & 1);
  endfunction

  function automatic longint sh(input longint value, input int shift);
    return (shift > 0) ? rnd(value, shift) : value <<< (-shift);
  endfunction

  function automatic int expected_shift(input ppl_range_t range, input bit inverse);
    longint high;
    longint low;
    longint q_high;
    longint q_low;
    q_high = inverse ? -longint'(range.q_min) : longint'(range.q_max);
    q_low  = inverse ? -longint'(range.q_max) : longint'(range.q_min);
    high   = (longint'(range.i_max) > q_high) ? longint'(range.i_max) : q_high;
    low    = (longint'(range.i_min) < q_low) ? longint'(range.i_min) : q_low;
    for (int shift = -15; shift <= 5; shift++) begin
      if (sh(high, shift) <= 32767 && sh(low, shift) >= -32768) return shift;
    end
    return 99;
  endfunction

  // lowest value that a shift takes to -32768 or above, found with the rounding model
  function automatic longint low_edge(input int shift);
    longint value = (shift > 0) ? (longint'(-32768) <<< shift) : (longint'(-32768) >>> (-shift));
    while (sh(value - 1, shift) >= -32768) value--;
    while (sh(value, shift) < -32768) value++;
    return value;
  endfunction

  int word_scale = 0;
  int low_edges = 0;

  // a scale of 1 to 12 keeps a pass's words small, so a stale range cannot hide behind extremes
  function automatic logic signed [WordWidth-1:0] random_word();
    if (word_scale > 0)
      return WordWidth'(int'($urandom_range(0, 1 << word_scale)) - (1 << (word_scale - 1)));
    case ($urandom_range(
        0, 5
    ))
      0: return {1'b1, {(WordWidth - 1) {1'b0}}};
      1: return {1'b0, {(WordWidth - 1) {1'b1}}};
      2: return WordWidth'($urandom_range(0, 3)) - 2;
      3: return WordWidth'($urandom) >>> $urandom_range(0, 18);
      default: return WordWidth'($urandom);
    endcase
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > Watchdog) begin
      $display("FAIL: cycle watchdog");
      $display("%0d passed, %0d failed", passed, failed + 1);
      $finish;
    end
  end

  // range tracker stimulus and model
  task automatic run_range(input int groups);
    ppl_range_t expected_queue[$];
    ppl_range_t open_range;
    bit         open;
    int         pending       [$];
    open = 1'b0;
    for (int group = 0; group < groups + 16; group++) begin
      @(negedge clk);
      range_valid_in = (group < groups) && ($urandom_range(0, 3) != 0);
      range_lanes = NumLanes'($urandom);
      range_last = ($urandom_range(0, 9) == 0);

      // the last group closes the pass, so the next call starts a fresh one
      if (group == groups - 1) begin
        range_valid_in = 1'b1;
        range_last = 1'b1;
      end
      if (!open) word_scale = (group == 0 || $urandom_range(0, 2) == 0) ? $urandom_range(1, 12) : 0;
      for (int lane = 0; lane < NumLanes; lane++)
      range_data[lane] = '{q: random_word(), i: random_word()};
      if (range_valid_in && range_last) range_lanes[0] = 1'b1;
      if (range_valid_in) begin
        for (int lane = 0; lane < NumLanes; lane++) begin
          if (range_lanes[lane]) begin
            if (!open) begin
              open_range = '{
                  i_max: range_data[lane].i,
                  i_min: range_data[lane].i,
                  q_max: range_data[lane].q,
                  q_min: range_data[lane].q
              };
              open = 1'b1;
            end else begin
              if (range_data[lane].i > open_range.i_max) open_range.i_max = range_data[lane].i;
              if (range_data[lane].i < open_range.i_min) open_range.i_min = range_data[lane].i;
              if (range_data[lane].q > open_range.q_max) open_range.q_max = range_data[lane].q;
              if (range_data[lane].q < open_range.q_min) open_range.q_min = range_data[lane].q;
            end
          end
        end
        if (range_last) begin
          expected_queue.push_back(open_range);
          pending.push_back(cycle + RangeLatency);
          open = 1'b0;
          if (counted) ranges_planned++;
        end
      end
      if (counted && group < groups) groups_driven++;
      @(posedge clk);
      #0.1;
      if (range_valid_out) begin
        check(expected_queue.size() > 0, "range without a finished pass");
        if (expected_queue.size() > 0) begin
          check(range_out == expected_queue[0], $sformatf(
                "range %p, expected %p", range_out, expected_queue[0]));
          check(pending[0] == cycle, $sformatf("range latency, due at %0d", pending[0]));
          if (counted) ranges_compared++;
          void'(expected_queue.pop_front());
          void'(pending.pop_front());
        end
      end
    end
    check(expected_queue.size() == 0, "finished passes without a range");
    range_valid_in = 1'b0;
  endtask

  // output shift stimulus and model
  task automatic run_shift(input int count);
    int expected[$];
    for (int index = 0; index < count + 4; index++) begin
      @(negedge clk);
      shift_valid_in = (index < count);
      shift_inverse = $urandom_range(0, 1);
      shift_range.i_max = random_word();
      shift_range.i_min = random_word();
      shift_range.q_max = random_word();
      shift_range.q_min = random_word();
      if ($urandom_range(0, 3) == 0) begin
        int shift = $urandom_range(1, 5);
        longint edge_value = (longint'(32767) <<< shift) + (longint'(1) <<< (shift - 1))
            - $urandom_range(
            0, 1
        );
        shift_range.i_max = WordWidth'(edge_value);
        shift_range.i_min = -WordWidth'(edge_value) - WordWidth'($urandom_range(0, 1));
      end
      if (shift_range.i_min > shift_range.i_max) shift_range.i_min = shift_range.i_max;
      if (shift_range.q_min > shift_range.q_max) shift_range.q_min = shift_range.q_max;

      // Low edge alone, on I or on the Q that the direction sees, at or one below the lowest
      // value of the shift. Shifts above 3 are left out because their edge needs more than 20 bits.
      if ($urandom_range(0, 3) == 0) begin
        int shift = $urandom_range(0, 18) - 15;
        longint edge_value = low_edge(shift) - $urandom_range(0, 1);
        shift_range = '0;
        if ($urandom_range(0, 1)) shift_range.i_min = WordWidth'(edge_value);
        else if (shift_inverse) shift_range.q_max = WordWidth'(-edge_value);
        else shift_range.q_min = WordWidth'(edge_value);
        low_edges++;
      end
      if (shift_valid_in) expected.push_back(expected_shift(shift_range, shift_inverse));
      @(posedge clk);
      #0.1;
      if (shift_valid_out) begin
        check(expected.size() > 0, "shift without a request");
        if (expected.size() > 0) begin
          check(int'(shift_out) == expected[0], $sformatf(
                "shift %0d, expected %0d", shift_out, expected[0]));
          shifts_compared++;
          void'(expected.pop_front());
        end
      end
    end
    check(expected.size() == 0, "requests without a shift");
    shift_valid_in = 1'b0;
  endtask

  function automatic int magnitude(input logic signed [SampleWidth-1:0] value);
    return (value < 0) ? -int'(value) : int'(value);
  endfunction

  // drain peak stimulus and model, jobs back to back or apart, one result a job
  task automatic run_peak(input int beats);
    int expected_queue[$];
    int pending[$];
    int open_peak = 0;
    for (int beat = 0; beat < beats + 16; beat++) begin
      @(negedge clk);
      peak_valid_in = (beat < beats) && ($urandom_range(0, 3) != 0);
      peak_last = ($urandom_range(0, 7) == 0);
      if (beat == beats - 1) begin
        peak_valid_in = 1'b1;
        peak_last = 1'b1;
      end
      for (int sample = 0; sample < BeatSamples; sample ++) begin
        peak_samples[sample].i = ($urandom_range(0, 15) == 0) ? 16'sh8000 :
            SampleWidth'($urandom) >>> $urandom_range(0, 15);
        peak_samples[sample].q = ($urandom_range(0, 7) == 0) ? 16'sh8000 :
            SampleWidth'($urandom) >>> $urandom_range(0, 15);
      end
      if (peak_valid_in) begin
        for (int sample = 0; sample < BeatSamples; sample ++) begin
          if (magnitude(peak_samples[sample].i) > open_peak) begin
            open_peak = magnitude(peak_samples[sample].i);
          end
          if (magnitude(peak_samples[sample].q) > open_peak) begin
            open_peak = magnitude(peak_samples[sample].q);
          end
        end
        if (peak_last) begin
          expected_queue.push_back(open_peak);
          pending.push_back(cycle + PeakStages + 1);
          open_peak = 0;
          peaks_planned++;
        end
      end
      if (beat < beats) beats_driven++;
      @(posedge clk);
      #0.1;
      if (peak_done) begin
        check(expected_queue.size() > 0, "peak without a finished job");
        if (expected_queue.size() > 0) begin
          check(int'(peak_out) == expected_queue[0], $sformatf(
                "peak %0d, expected %0d", peak_out, expected_queue[0]));
          check(pending[0] == cycle, $sformatf("peak latency, due at %0d", pending[0]));
          peaks_compared++;
          void'(expected_queue.pop_front());
          void'(pending.pop_front());
        end
      end else if (pending.size() > 0) begin
        check(pending[0] != cycle, "peak missing after the last beat");
      end
    end
    check(expected_queue.size() == 0, "finished jobs without a peak");
    peak_valid_in = 1'b0;
    peak_last = 1'b0;
  endtask

  task automatic reset_all();
    range_valid_in = 1'b0;
    range_last = 1'b0;
    shift_valid_in = 1'b0;
    peak_valid_in = 1'b0;
    peak_last = 1'b0;
    rst_ni = 1'b0;
    repeat (3) @(negedge clk);
    rst_ni = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    reset_all();

    // done and peak stay clear after reset until a job's last beat
    repeat (4) begin
      @(posedge clk);
      #0.1;
      check(!peak_done, "peak unit done after reset");
    end

    run_range(RangeGroups);
    word_scale = 0;
    run_shift(Shifts);
    check(low_edges > 500, $sformatf("low edges of the output shift (%0d)", low_edges));
    run_peak(PeakBeats);

    // again from a fresh reset in the middle of a pass
    counted = 1'b0;
    fork
      run_range(200);
      begin
        repeat (57) @(negedge clk);
        rst_ni = 1'b0;
      end
    join_any
    disable fork;
    counted = 1'b1;
    reset_all();
    run_range(RangeGroupsAfterReset);

    $display(
        "parts: %0d range groups driven (%0d planned), %0d ranges compared (%0d planned), %0d shifts compared (%0d planned), %0d peak beats driven (%0d planned), %0d peaks compared (%0d planned)",
        groups_driven, GroupsPlanned, ranges_compared, ranges_planned, shifts_compared, Shifts,
        beats_driven, PeakBeats, peaks_compared, peaks_planned);
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
