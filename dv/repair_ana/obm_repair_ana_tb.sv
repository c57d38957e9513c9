// Repair analyzer testbench

module obm_repair_ana_tb
  import obm_repair_pkg::*;
  import obm_repair_ana_pkg::*;
  import obm_tb_pkg::word_t;
  import obm_tb_pkg::obm_tb_prng;
#(
    parameter int unsigned NUM_MEMS  = 128,
    parameter int unsigned NUM_SLOTS = 8
);

  localparam obr_geom_table_t GEOM = ANA_GEOM;
  localparam int unsigned MAX_W = obr_max_width(GEOM, NUM_MEMS);
  localparam int unsigned AW = obr_table_aw(NUM_MEMS);
  localparam int unsigned MAX_MESSAGES = 40;

  // Clock, reset and the stream
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic fs_valid = 1'b0;
  logic fs_ready;
  logic [1:0] fs_kind = '0;
  logic [OBR_MEM_W-1:0] fs_mem = '0;
  logic [OBR_ADDR_W-1:0] fs_addr = '0;
  logic [MAX_W-1:0] fs_mask = '0;
  int fs_tag = -1;

  always #5 clk = ~clk;

  obm_repair_tbl_if #(.AW(AW)) ana_port ();
  obm_repair_tbl_if #(.AW(AW)) win_port ();
  obm_repair_tbl_if #(.AW(AW)) ldr_port ();
  obm_repair_ctl_if ctl ();

  obm_repair_analyzer #(
      .NUM_MEMS (NUM_MEMS),
      .GEOM     (GEOM),
      .NUM_SLOTS(NUM_SLOTS)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .fs_valid_i(fs_valid),
      .fs_ready_o(fs_ready),
      .fs_kind_i (fs_kind),
      .fs_mem_i  (fs_mem),
      .fs_addr_i (fs_addr),
      .fs_mask_i (fs_mask),
      .tbl       (ana_port.user),
      .ctl       (ctl.analyzer)
  );

  obm_repair_table #(
      .NUM_MEMS(NUM_MEMS)
  ) u_table (
      .clk_i (clk),
      .rst_ni(rst_n),
      .ana   (ana_port.store),
      .win   (win_port.store),
      .ldr   (ldr_port.store)
  );

  // Register file side of the control interface
  initial begin
    ctl.cmd_chain_load = 1'b0;
    ctl.cmd_program = 1'b0;
    ctl.unlocked = 1'b0;
    ctl.timing = OBR_FUSE_TIMING_RESET;
    ctl.lstate = OBR_LSTATE_IDLE;
    ctl.ready = 1'b1;
    ctl.fuse_next = '0;
    ctl.err_loader = '0;
    ctl.evt_done = 1'b0;
    ctl.evt_chain_load = 1'b0;
    ctl.evt_record = 1'b0;
    ctl.evt_verify_fail = 1'b0;
  end

  // Shared state
  ana_ref ref_model = new(NUM_MEMS, NUM_SLOTS, GEOM);
  obm_tb_prng prng;
  int unsigned seed = 1;
  int unsigned errors = 0;
  string first_error = "";
  int unsigned cycle = 0;
  int unsigned watchdog = 4_000_000;
  string test_name = "exact";

  function automatic void fail(string message);
    if (errors == 0) first_error = message;
    errors++;
    if (errors <= MAX_MESSAGES) $display("ERROR: cycle %0d: %s", cycle, message);
    if (errors == MAX_MESSAGES) $display("further errors are counted only");
    obm_tb_pkg::stop_at_error($sformatf(
                              "TEST FAILED: %0d errors, stopped at cycle %0d", errors, cycle));
  endfunction

  `include "obm_repair_ana_ports.svh"
  `include "obm_repair_ana_monitor.svh"
  `include "obm_repair_ana_exact.svh"
  `include "obm_repair_ana_stream.svh"

  // Stop a hung test
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= watchdog) begin
      $display("TEST FAILED: watchdog at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin : main
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("test=%s", test_name));
    prng = new(seed);
    $display("test %s: %0d memories, %0d slots, seed %0d", test_name, NUM_MEMS, NUM_SLOTS, seed);

    // Release the reset
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1'b1;
    idle(2);

    if (test_name == "exact") run_exact();
    else if (test_name == "stream") run_stream();
    else fail($sformatf("unknown test %s", test_name));

    if (ref_model.unknown_base != 0)
      fail($sformatf("%0d analyses began on a row of unknown content", ref_model.unknown_base));
    if (errors == 0) $display("TEST PASSED: %s, %0d cycles", test_name, cycle);
    else
      $display(
          "TEST FAILED: %s, %0d errors, the first at its cycle: %s", test_name, errors, first_error
      );
    $finish;
  end

endmodule
