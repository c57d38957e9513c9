// Wrapper proof harness under random traffic

module obm_wrapper_formal_tb #(
    parameter bit CHECK_FETCH = 1'b0
);
  timeunit 1ns; timeprecision 1ps;

  localparam int unsigned NUM_BENCHES = 3;
  localparam int unsigned WATCHDOG_CYCLES = 400_000;

  `include "obm_tb_bench.svh"

  bit [NUM_BENCHES-1:0] failed;

  // Geometries of the proofs
  obm_wrapper_formal_bench #(
      .DEPTH(8),
      .WIDTH(4),
      .FORCED_SLOT_EN(1'b1),
      .CHECK_FETCH(CHECK_FETCH),
      .SEED(32'h0808_0001),
      .NAME("d8w4")
  ) u_d8w4 (
      .clk(clk),
      .done(done[0]),
      .failed(failed[0])
  );

  obm_wrapper_formal_bench #(
      .DEPTH(8),
      .WIDTH(4),
      .FORCED_SLOT_EN(1'b0),
      .CHECK_FETCH(CHECK_FETCH),
      .SEED(32'h0808_0002),
      .NAME("d8w4_noforce")
  ) u_d8w4_noforce (
      .clk(clk),
      .done(done[1]),
      .failed(failed[1])
  );

  obm_wrapper_formal_bench #(
      .DEPTH(6),
      .WIDTH(4),
      .FORCED_SLOT_EN(1'b1),
      .CHECK_FETCH(CHECK_FETCH),
      .SEED(32'h0606_0003),
      .NAME("d6w4")
  ) u_d6w4 (
      .clk(clk),
      .done(done[2]),
      .failed(failed[2])
  );

  // Wait for every bench, then judge
  initial begin
    wait (&done);
    if (|failed) begin
      $display("TEST FAILED: benches failed %b", failed);
    end else begin
      $display("TEST PASSED: wrapper harness traffic, fetch checks %0d, %0d cycles", CHECK_FETCH,
               cycle);
    end
    $finish;
  end

endmodule
