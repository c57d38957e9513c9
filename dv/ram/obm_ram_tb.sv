// ASAP7 RAM mapping testbench

module obm_ram_tb;

  localparam int unsigned NUM_BENCHES = 8;
  localparam int unsigned WATCHDOG_CYCLES = 100_000;

  `include "obm_tb_bench.svh"

  int unsigned errors[NUM_BENCHES];

  obm_ram_bench #(
      .DEPTH(64),
      .WIDTH(8),
      .SEED (3)
  ) u_64x8 (
      .clk   (clk),
      .done  (done[0]),
      .errors(errors[0])
  );

  obm_ram_bench #(
      .DEPTH(100),
      .WIDTH(13),
      .SEED (5)
  ) u_100x13 (
      .clk   (clk),
      .done  (done[1]),
      .errors(errors[1])
  );

  obm_ram_bench #(
      .DEPTH(4096),
      .WIDTH(144),
      .SEED (7)
  ) u_4096x144 (
      .clk   (clk),
      .done  (done[2]),
      .errors(errors[2])
  );

  obm_ram_bench #(
      .DEPTH(16384),
      .WIDTH(8),
      .SEED (11)
  ) u_16384x8 (
      .clk   (clk),
      .done  (done[3]),
      .errors(errors[3])
  );

  obm_ram_bench #(
      .DEPTH(1024),
      .WIDTH(144),
      .SEED (13)
  ) u_1024x144 (
      .clk   (clk),
      .done  (done[4]),
      .errors(errors[4])
  );

  obm_ram_bench #(
      .DEPTH(128),
      .WIDTH(64),
      .SEED (17)
  ) u_128x64 (
      .clk   (clk),
      .done  (done[5]),
      .errors(errors[5])
  );

  obm_ram_bench #(
      .DEPTH(3000),
      .WIDTH(8),
      .SEED (19)
  ) u_3000x8 (
      .clk   (clk),
      .done  (done[6]),
      .errors(errors[6])
  );

  obm_ram_bench #(
      .DEPTH(64),
      .WIDTH(144),
      .SEED (23)
  ) u_64x144 (
      .clk   (clk),
      .done  (done[7]),
      .errors(errors[7])
  );

  // Verdict
  initial begin
    int unsigned total;
    wait (&done);
    total = bench_total(errors);
    if (total == 0) $display("TEST PASSED: ram, %0d geometries", NUM_BENCHES);
    else $display("TEST FAILED: ram, %0d errors", total);
    $finish;
  end

endmodule
