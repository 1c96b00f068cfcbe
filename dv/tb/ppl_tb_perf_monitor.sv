module ppl_tb_perf_monitor (
    input logic clk_i,
    input logic rst_ni,
    input logic pass_start,
    input logic pass_last_read,
    input logic job_start,
    input logic loaded_valid_i,
    input logic loaded_ready_o
);

  localparam int TurnaroundBudget = 15;
  localparam int JobLead = 8;

  longint cycle;
  longint last_read_cycle;
  bit     last_read_seen;
  longint accept_cycle;
  int     turnaround_min = 1 << 30;
  int     turnaround_max;
  int     turnaround_count;
  int     job_gap_max;
  int     job_gap_count;
  int     violations;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_read_seen <= 1'b0;
      accept_cycle   <= 0;
    end else begin
      cycle <= cycle + 1;
      if (loaded_valid_i && loaded_ready_o) accept_cycle <= cycle;

      // a job taken by compute the address generator's lead time ahead must follow at once
      if (pass_start && last_read_seen) begin
        if (!job_start) begin
          turnaround_min   <= (int'(cycle - last_read_cycle) < turnaround_min) ?
              int'(cycle - last_read_cycle) : turnaround_min;
          turnaround_max   <= (int'(cycle - last_read_cycle) > turnaround_max) ?
              int'(cycle - last_read_cycle) : turnaround_max;
          turnaround_count <= turnaround_count + 1;
          if (cycle - last_read_cycle > TurnaroundBudget) violations <= violations + 1;
        end else if (accept_cycle + JobLead <= last_read_cycle) begin
          job_gap_max   <= (int'(cycle - last_read_cycle) > job_gap_max) ?
              int'(cycle - last_read_cycle) : job_gap_max;
          job_gap_count <= job_gap_count + 1;
          if (cycle - last_read_cycle > 1) violations <= violations + 1;
        end
      end

      if (pass_last_read) begin
        last_read_cycle  <= cycle;
        last_read_seen   <= 1'b1;
      end
    end
  end

  final begin
    if (turnaround_count > 0) begin
      $display("perf turnaround: %0d to %0d cycles from last read to first read over %0d passes",
               turnaround_min, turnaround_max, turnaround_count);
      $display("perf job boundary: at most %0d cycles over %0d boundaries with the next job already in compute",
               job_gap_max, job_gap_count);
      $display("perf budget: %0d violations (turnaround over %0d cycles or a gap between jobs)",
               violations, TurnaroundBudget);
    end
  end

endmodule

bind ppl_compute ppl_tb_perf_monitor u_perf_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .pass_start(pass_start),
    .pass_last_read(pass_last_read),
    .job_start(job_start),
    .loaded_valid_i(loaded_valid_i),
    .loaded_ready_o(loaded_ready_o)
);
