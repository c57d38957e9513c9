// Array wrapper testbench

module obm_wrapper_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NUM_BENCHES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  bit clk = 1'b0;
  bit [NUM_BENCHES-1:0] done;
  bit [NUM_BENCHES-1:0] failed;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= WATCHDOG_CYCLES) begin
      $display("TEST FAILED: watchdog at cycle %0d, benches done %b", cycle, done);
      $fatal(1, "watchdog");
    end
  end

  // Geometries: shallow, non-power of two, tiny and wide, odd width, no forced slots
  obm_wrapper_bench #(
      .DEPTH(64),
      .WIDTH(8),
      .FORCED_SLOT_EN(1'b1),
      .SEED(32'h1234_5678),
      .NAME("d64w8")
  ) u_d64w8 (
      .clk(clk),
      .done(done[0]),
      .failed(failed[0])
  );

  obm_wrapper_bench #(
      .DEPTH(100),
      .WIDTH(13),
      .FORCED_SLOT_EN(1'b1),
      .SEED(32'h0bad_cafe),
      .NAME("d100w13")
  ) u_d100w13 (
      .clk(clk),
      .done(done[1]),
      .failed(failed[1])
  );

  obm_wrapper_bench #(
      .DEPTH(9),
      .WIDTH(144),
      .FORCED_SLOT_EN(1'b1),
      .SEED(32'h5eed_0009),
      .NAME("d9w144")
  ) u_d9w144 (
      .clk(clk),
      .done(done[2]),
      .failed(failed[2])
  );

  obm_wrapper_bench #(
      .DEPTH(8),
      .WIDTH(4),
      .FORCED_SLOT_EN(1'b1),
      .SEED(32'h0000_0808),
      .NAME("d8w4")
  ) u_d8w4 (
      .clk(clk),
      .done(done[3]),
      .failed(failed[3])
  );

  obm_wrapper_bench #(
      .DEPTH(64),
      .WIDTH(144),
      .FORCED_SLOT_EN(1'b0),
      .SEED(32'h7777_0144),
      .NAME("d64w144_noforce")
  ) u_d64w144_noforce (
      .clk(clk),
      .done(done[4]),
      .failed(failed[4])
  );

  // Collect the verdicts
  initial begin
    wait (&done);
    @(posedge clk);
    if (|failed) begin
      $display("TEST FAILED: benches failing %b", failed);
    end else begin
      $display("TEST PASSED: %0d wrapper benches, %0d cycles", NUM_BENCHES, cycle);
    end
    $finish;
  end

endmodule
