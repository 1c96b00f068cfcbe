function automatic void fail(string message);
  errors++;
  if (errors <= 20) begin
    $display("ERROR at cycle %0d: %s", cycle, message);
    $fflush();
  end
endfunction

initial begin
  repeat (WatchdogCycles) @(posedge clk_i);
  $display("ERROR watchdog expired");
  $display("%0d passed, %0d failed", passed, failed + 1);
  $finish;
end
