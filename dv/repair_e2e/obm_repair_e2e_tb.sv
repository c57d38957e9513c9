// Repair block end-to-end testbench

`include "obm_apb_host.svh"

module obm_repair_e2e_tb
  import obm_repair_pkg::*;
  import obm_repair_e2e_pkg::*;
#(
    parameter int unsigned BUILD = 0
);
  localparam int unsigned HALF_PERIOD = 5;
  localparam int unsigned NUM_SLOTS = BUILD == 1 ? 1 : 8;
  localparam int unsigned FAW = obr_log2(E2E_FUSE_WORDS);
  localparam int unsigned CHAIN_DIV = 4;
  localparam int unsigned CHAIN_LEN = obr_chain_len(E2E_GEOM, E2E_MEMS);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic seg_rst_n = 1'b0;
  logic pgm_allow = 1'b1;

  always #(HALF_PERIOD) clk = ~clk;

  // Fail stream
  logic                             fs_valid;
  logic                             fs_ready;
  logic [           1:0]            fs_kind;
  logic [ OBR_MEM_W-1:0]            fs_mem;
  logic [OBR_ADDR_W-1:0]            fs_addr;
  logic [     E2E_W-1:0]            fs_mask;

  // Fuse macro pins
  logic [       FAW-1:0]            fuse_addr;
  logic                             fuse_read;
  logic [          31:0]            fuse_rdata;
  logic                             fuse_pgm;
  logic [           4:0]            fuse_bit;
  logic                             fuse_supply;

  // Repair chain
  logic                             chain_head;
  logic [    E2E_MEMS:0]            chain_link;
  logic                             chain_shift;
  logic                             chain_capture;
  logic                             chain_update;
  logic                             repair_ready;
  logic                             irq;

  // Memory ports from the engine
  logic [  E2E_MEMS-1:0]            mem_req;
  logic [  E2E_MEMS-1:0]            mem_we;
  logic [  E2E_MEMS-1:0][     13:0] mem_addr;
  logic [  E2E_MEMS-1:0][E2E_W-1:0] mem_wdata;
  logic [  E2E_MEMS-1:0][E2E_W-1:0] mem_rdata;

  obm_apb_if apb_if (.clk(clk));

  obm_repair_top #(
      .NUM_MEMS  (E2E_MEMS),
      .GEOM      (E2E_GEOM),
      .NUM_SLOTS (NUM_SLOTS),
      .FUSE_WORDS(E2E_FUSE_WORDS),
      .CHAIN_DIV (CHAIN_DIV)
  ) u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fs_valid_i     (fs_valid),
      .fs_ready_o     (fs_ready),
      .fs_kind_i      (fs_kind),
      .fs_mem_i       (fs_mem),
      .fs_addr_i      (fs_addr),
      .fs_mask_i      (fs_mask),
      .psel_i         (apb_if.psel),
      .penable_i      (apb_if.penable),
      .pwrite_i       (apb_if.pwrite),
      .paddr_i        (apb_if.paddr[12:0]),
      .pwdata_i       (apb_if.pwdata),
      .pstrb_i        (apb_if.pstrb),
      .pprot_i        (apb_if.pprot),
      .prdata_o       (apb_if.prdata),
      .pready_o       (apb_if.pready),
      .pslverr_o      (apb_if.pslverr),
      .irq_o          (irq),
      .fuse_addr_o    (fuse_addr),
      .fuse_read_o    (fuse_read),
      .fuse_rdata_i   (fuse_rdata),
      .fuse_pgm_o     (fuse_pgm),
      .fuse_bit_o     (fuse_bit),
      .fuse_supply_o  (fuse_supply),
      .pgm_allow_i    (pgm_allow),
      .chain_so_o     (chain_head),
      .chain_si_i     (chain_link[E2E_MEMS]),
      .chain_shift_o  (chain_shift),
      .chain_capture_o(chain_capture),
      .chain_update_o (chain_update),
      .repair_ready_o (repair_ready)
  );

  // Power the fuse macro after two clock edges of the first reset. The block's flops hold
  // random values until the first edge, which the macro would take for an aborted pulse.
  logic fuse_powered = 1'b0;

  initial begin
    repeat (2) @(posedge clk);
    #1;
    fuse_powered = 1'b1;
  end

  obm_repair_fuse_model #(
      .WORDS(E2E_FUSE_WORDS),
      .AW   (FAW)
  ) u_fuse (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .addr_i  (fuse_addr),
      .read_i  (fuse_read && fuse_powered),
      .rdata_o (fuse_rdata),
      .pgm_i   (fuse_pgm && fuse_powered),
      .bit_i   (fuse_bit),
      .supply_i(fuse_supply && fuse_powered)
  );

  obm_repair_engine #(
      .HALF_PERIOD(HALF_PERIOD)
  ) u_engine (
      .clk_i      (clk),
      .mem_req_o  (mem_req),
      .mem_we_o   (mem_we),
      .mem_addr_o (mem_addr),
      .mem_wdata_o(mem_wdata),
      .mem_rdata_i(mem_rdata),
      .fs_valid_o (fs_valid),
      .fs_ready_i (fs_ready),
      .fs_kind_o  (fs_kind),
      .fs_mem_o   (fs_mem),
      .fs_addr_o  (fs_addr),
      .fs_mask_o  (fs_mask)
  );

  // One segment and one memory per entry of the geometry
  assign chain_link[0] = chain_head;

  for (genvar k = 0; k < E2E_MEMS; k++) begin : g_mem
    logic                    loaded;
    logic [             1:0] row_en;
    logic [2*OBR_ADDR_W-1:0] row_addr;
    logic [             1:0] io_en;
    logic [  2*OBR_IO_W-1:0] io_addr;

    obm_repair_segment #(
        .DEPTH     (E2E_GEOM[k].depth),
        .WIDTH     (E2E_GEOM[k].width),
        .ROW_MUX   (E2E_GEOM[k].row_mux),
        .SPARE_ROWS(E2E_GEOM[k].spare_rows),
        .SPARE_IOS (E2E_GEOM[k].spare_ios)
    ) u_segment (
        .clk_i     (clk),
        .rst_ni    (seg_rst_n),
        .chain_si_i(chain_link[k]),
        .chain_so_o(chain_link[k+1]),
        .shift_i   (chain_shift),
        .capture_i (chain_capture),
        .update_i  (chain_update),
        .loaded_o  (loaded),
        .row_en_o  (row_en),
        .row_addr_o(row_addr),
        .io_en_o   (io_en),
        .io_addr_o (io_addr)
    );

    obm_repair_sram_model #(
        .MEM       (k),
        .DEPTH     (E2E_GEOM[k].depth),
        .WIDTH     (E2E_GEOM[k].width),
        .ROW_MUX   (E2E_GEOM[k].row_mux),
        .SPARE_ROWS(E2E_GEOM[k].spare_rows),
        .SPARE_IOS (E2E_GEOM[k].spare_ios)
    ) u_sram (
        .clk_i     (clk),
        .req_i     (mem_req[k]),
        .we_i      (mem_we[k]),
        .addr_i    (mem_addr[k]),
        .wdata_i   (mem_wdata[k]),
        .rdata_o   (mem_rdata[k]),
        .loaded_i  (loaded),
        .row_en_i  (row_en),
        .row_addr_i(row_addr),
        .io_en_i   (io_en),
        .io_addr_i (io_addr)
    );

    // Segment outputs never change at a shift
    logic [2+2*OBR_ADDR_W+2+2*OBR_IO_W:0] outputs_before;
    logic shift_before = 1'b0;
    always @(posedge clk) begin
      if (seg_rst_n && shift_before && !$isunknown(
              outputs_before
          ) && {loaded, row_en, row_addr, io_en, io_addr} !== outputs_before)
        fail($sformatf("segment %0d outputs changed at a shift", k));
      shift_before   <= chain_shift;
      outputs_before <= {loaded, row_en, row_addr, io_en, io_addr};
    end
  end

  // Chain strobes: one at a time, CHAIN_DIV cycles apart, data steady two cycles before a shift
  int unsigned since_strobe = 1000;
  logic        chain_head_before;

  always @(posedge clk) begin
    automatic int unsigned strobes = 32'(chain_shift) + 32'(chain_capture) + 32'(chain_update);
    if (rst_n) begin
      if (strobes > 1) fail("more than one chain strobe in a cycle");
      if (strobes != 0 && since_strobe < CHAIN_DIV)
        fail($sformatf("chain strobe %0d cycles after the one before", since_strobe));
      if (chain_shift && chain_head !== chain_head_before)
        fail("chain_so_o set less than two cycles before the end of its shift strobe");
    end
    since_strobe <= strobes != 0 ? 1 : (since_strobe < 1000 ? since_strobe + 1 : since_strobe);
    chain_head_before <= chain_head;
  end

  // Checks and progress. Loop bounds in the tests are variables, so that Verilator does not
  // unroll the loops at every inlined call.
  int unsigned errors = 0;
  int unsigned mem_count = E2E_MEMS;
  int unsigned fuse_words = E2E_FUSE_WORDS;
  int unsigned window_last = 4;
  obm_apb_host apb;
  int unsigned cycle = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string text);
    errors++;
    $display("[%0t] ERROR: %s", $time, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at %0t", text, $time));
  endfunction

  function automatic void note(string text);
    $display("[%0t] %s", $time, text);
  endfunction

  // Check that fs_ready_o and irq_o hold still between clock edges. Both come from registered
  // state, so neither may follow the stream or APB inputs that change at the falling edge.
  always @(posedge clk) begin
    logic ready_early;
    logic irq_early;
    logic rst_early;
    #1;
    ready_early = fs_ready;
    irq_early = irq;
    rst_early = rst_n;
    #(2 * HALF_PERIOD - 2);
    if (rst_early && rst_n && fs_ready !== ready_early)
      fail($sformatf("fs_ready_o changed from %b to %b within a cycle", ready_early, fs_ready));
    if (rst_early && rst_n && irq !== irq_early)
      fail($sformatf("irq_o changed from %b to %b within a cycle", irq_early, irq));
  end

  // Log the CMD writes with the number of records the stream has taken up to and including
  // the cycle of the write
  typedef struct {
    logic [31:0] data;
    int unsigned taken;
    bit          record_in_cycle;
    bit [1:0]    kind;
    int unsigned at_cycle;
  } cmd_mark_t;

  cmd_mark_t   cmd_marks[$];
  int unsigned applied_total = 0;

  always @(posedge clk) begin
    if (rst_n && apb_if.psel && apb_if.penable && apb_if.pready === 1'b1 && apb_if.pwrite &&
        apb_if.paddr == 16'h0014 && apb_if.pstrb == 4'hF && apb_if.pprot[0]) begin
      cmd_mark_t mark;
      mark.data = apb_if.pwdata;
      mark.taken = applied_total + u_engine.taken_log.size();
      mark.record_in_cycle = fs_valid && fs_ready === 1'b1;
      mark.kind = fs_kind;
      mark.at_cycle = cycle;
      cmd_marks.push_back(mark);
    end
  end

  `include "obm_repair_e2e_tests.svh"

  // Watchdog
  initial begin
    automatic int unsigned limit = 3_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("TEST FAILED: watchdog after %0d cycles", limit);
    $finish;
  end

  // Test selection
  initial begin
    automatic string test_name = "flow";
    automatic int unsigned seed = 1;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    apb = new(apb_if, HALF_PERIOD, "apb");
    apb.idle();
    note($sformatf(
         "test %s, build %0d, %0d slots, chain length %0d", test_name, BUILD, NUM_SLOTS, CHAIN_LEN
         ));
    case (test_name)
      "flow":   test_flow();
      "rdr1":   test_rdr1();
      "rdr3":   test_rdr3();
      "stream": test_stream();
      "rate":   test_rate();
      "abort":  test_abort();
      "cmd":    test_cmd();
      "irq":    test_irq();
      "clear":  test_clear();
      "slots":  test_slots();
      default:  fail($sformatf("unknown test %s", test_name));
    endcase
    finish_test();
  end
endmodule
