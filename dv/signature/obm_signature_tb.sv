// Signature unit testbench

module obm_signature_tb;

  localparam int unsigned NUM_BENCHES = 6;
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  `include "obm_tb_bench.svh"

  int unsigned errors[NUM_BENCHES];

  obm_signature_bench #(
      .WIDTH(8),
      .SEED (11)
  ) u_bench_8 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  obm_signature_bench #(
      .WIDTH(9),
      .SEED (23)
  ) u_bench_9 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  obm_signature_bench #(
      .WIDTH(13),
      .SEED (37)
  ) u_bench_13 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  obm_signature_bench #(
      .WIDTH      (13),
      .EXTENDED_EN(1'b0),
      .SEED       (41)
  ) u_bench_13_base (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  obm_signature_bench #(
      .WIDTH(64),
      .SEED (53)
  ) u_bench_64 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  obm_signature_bench #(
      .WIDTH(144),
      .SEED (67)
  ) u_bench_144 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = bench_total(errors);
    if (total == 0) $display("TEST PASSED: signature, widths 8 9 13 13-base 64 144");
    else $display("TEST FAILED: signature, %0d errors", total);
    $finish;
  end

endmodule
