// Testbench clock and watchdog

// Declare the clock and handshakes, sized by the NUM_BENCHES and WATCHDOG_CYCLES of the
// testbench module that includes this file
bit clk = 1'b0;
bit [NUM_BENCHES-1:0] done;
int unsigned cycle = 0;

always #5 clk = ~clk;

// Stop a hung test
always @(posedge clk) begin
  cycle <= cycle + 1;
  if (cycle >= WATCHDOG_CYCLES) begin
    $display("TEST FAILED: watchdog at cycle %0d, benches done %b", cycle, done);
    $fatal(1, "watchdog");
  end
end

// Add up one count over the benches
function automatic int unsigned bench_total(int unsigned counts[NUM_BENCHES]);
  int unsigned total = 0;
  foreach (counts[k]) total += counts[k];
  return total;
endfunction
