// Array wrapper testbench

module obm_wrapper_tb;
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NUM_BENCHES = 5;
  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;

  `include "obm_tb_bench.svh"

  bit [NUM_BENCHES-1:0] failed;
  int unsigned review_passed[NUM_BENCHES];
  int unsigned review_failed[NUM_BENCHES];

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
      .failed(failed[0]),
      .review_passed(review_passed[0]),
      .review_failed(review_failed[0])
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
      .failed(failed[1]),
      .review_passed(review_passed[1]),
      .review_failed(review_failed[1])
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
      .failed(failed[2]),
      .review_passed(review_passed[2]),
      .review_failed(review_failed[2])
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
      .failed(failed[3]),
      .review_passed(review_passed[3]),
      .review_failed(review_failed[3])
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
      .failed(failed[4]),
      .review_passed(review_passed[4]),
      .review_failed(review_failed[4])
  );

  // Collect the verdicts
  initial begin
    int unsigned passed_cases;
    int unsigned failed_cases;
    wait (&done);
    @(posedge clk);
    passed_cases = bench_total(review_passed);
    failed_cases = bench_total(review_failed);
    if (|failed) begin
      $display("TEST FAILED: benches failing %b, review cases %0d passed %0d failed", failed,
               passed_cases, failed_cases);
    end else begin
      $display("TEST PASSED: %0d wrapper benches, review cases %0d passed, %0d cycles",
               NUM_BENCHES, passed_cases, cycle);
    end
    $finish;
  end

endmodule
