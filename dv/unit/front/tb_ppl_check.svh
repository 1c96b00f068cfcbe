int passed = 0;
int failed = 0;
int cycles = 0;

task automatic check(input bit ok, input string what);
  if (ok) passed++;
  else begin
    failed++;
    if (failed < 30) $display("FAIL %s at cycle %0d", what, cycles);
  end
endtask

// one clock edge, with a watchdog for a run that never ends
task automatic count_cycle();
  cycles++;
  if (cycles > MaxCycles) begin
    failed++;
    $display("FAIL watchdog");
    $display("%0d passed, %0d failed", passed, failed);
    $finish;
  end
endtask
