// Gate-level test of the repair block

`timescale 1ns / 1ps

`include "obm_apb_host.svh"

module obm_gl_repair_tb;
  import obm_repair_pkg::*;
  import obm_repair_ref_pkg::*;

  // Build of obm_repair_synth_top in the layout
  localparam int unsigned NUM_MEMS = OBR_MAX_MEMS;
  localparam int unsigned NUM_SLOTS = 2;
  localparam int unsigned FUSE_WORDS = 256;
  localparam int unsigned DIV = 4;
  localparam int unsigned FAW = obr_log2(FUSE_WORDS);
  localparam int unsigned MAX_W = OBR_MAX_WIDTH;
  localparam int unsigned HALF = 5;
  localparam int unsigned BOOT_LIMIT = 56_000;

  // Geometry of obm_repair_synth_top, kept in step with its geometry lists
  localparam int unsigned NumDepths = 16;
  localparam int unsigned NumWidths = 9;
  localparam int unsigned NumMuxes = 4;
  typedef int unsigned depth_list_t[NumDepths];
  typedef int unsigned width_list_t[NumWidths];
  typedef int unsigned mux_list_t[NumMuxes];
  localparam depth_list_t DepthList = '{
      64,
      96,
      128,
      200,
      256,
      512,
      640,
      1000,
      1024,
      2048,
      3000,
      4096,
      6000,
      8192,
      12000,
      16384
  };
  localparam width_list_t WidthList = '{8, 13, 16, 32, 39, 64, 72, 100, 144};
  localparam mux_list_t MuxList = '{1, 2, 4, 8};

  function automatic obr_geom_t geom_entry(int unsigned k);
    return '{
        depth: DepthList[k%NumDepths],
        width: WidthList[(k+k/NumDepths)%NumWidths],
        row_mux: MuxList[(k/2)%NumMuxes],
        spare_rows: (k % 4 == 3) ? (k / 4) % 3 : 2,
        spare_ios: (k % 4 == 3) ? (k / 12) % 3 : 2
    };
  endfunction

`define GLR_GEOM_8(first) \
  geom_entry(first), geom_entry(first + 1), geom_entry(first + 2), geom_entry(first + 3), \
  geom_entry(first + 4), geom_entry(first + 5), geom_entry(first + 6), geom_entry(first + 7)

  localparam obr_geom_table_t GEOM = '{
      `GLR_GEOM_8(0),
      `GLR_GEOM_8(8),
      `GLR_GEOM_8(16),
      `GLR_GEOM_8(24),
      `GLR_GEOM_8(32),
      `GLR_GEOM_8(40),
      `GLR_GEOM_8(48),
      `GLR_GEOM_8(56),
      `GLR_GEOM_8(64),
      `GLR_GEOM_8(72),
      `GLR_GEOM_8(80),
      `GLR_GEOM_8(88),
      `GLR_GEOM_8(96),
      `GLR_GEOM_8(104),
      `GLR_GEOM_8(112),
      `GLR_GEOM_8(120)
  };
`undef GLR_GEOM_8

  localparam int unsigned CHAIN_LEN = obr_chain_len(GEOM, NUM_MEMS);

  // Clock, resets and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic seg_rst_n = 1'b0;
  logic pgm_allow = 1'b1;
  longint unsigned cycle = 0;

  always #(HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Fail stream
  logic fs_valid = 1'b0;
  logic fs_ready;
  logic [1:0] fs_kind = '0;
  logic [OBR_MEM_W-1:0] fs_mem = '0;
  logic [OBR_ADDR_W-1:0] fs_addr = '0;
  logic [MAX_W-1:0] fs_mask = '0;

  // APB, fuse macro and chain pins
  obm_apb_if apb (.clk(clk));
  logic irq;
  logic [FAW-1:0] fuse_addr;
  logic fuse_read;
  logic [31:0] fuse_rdata;
  logic fuse_pgm;
  logic [4:0] fuse_bit;
  logic fuse_supply;
  logic chain_so;
  logic chain_si;
  logic chain_shift;
  logic chain_capture;
  logic chain_update;
  logic repair_ready;

  // Select the layout's slot count when the RTL stands in for the netlist
`ifdef OBM_GL_RTL
  defparam dut.NUM_SLOTS = NUM_SLOTS;
`endif

  obm_repair_synth_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fs_valid_i     (fs_valid),
      .fs_ready_o     (fs_ready),
      .fs_kind_i      (fs_kind),
      .fs_mem_i       (fs_mem),
      .fs_addr_i      (fs_addr),
      .fs_mask_i      (fs_mask),
      .psel_i         (apb.psel),
      .penable_i      (apb.penable),
      .pwrite_i       (apb.pwrite),
      .paddr_i        (apb.paddr[OBR_APB_ADDR_W-1:0]),
      .pwdata_i       (apb.pwdata),
      .pstrb_i        (apb.pstrb),
      .pprot_i        (apb.pprot),
      .prdata_o       (apb.prdata),
      .pready_o       (apb.pready),
      .pslverr_o      (apb.pslverr),
      .irq_o          (irq),
      .fuse_addr_o    (fuse_addr),
      .fuse_read_o    (fuse_read),
      .fuse_rdata_i   (fuse_rdata),
      .fuse_pgm_o     (fuse_pgm),
      .fuse_bit_o     (fuse_bit),
      .fuse_supply_o  (fuse_supply),
      .pgm_allow_i    (pgm_allow),
      .chain_so_o     (chain_so),
      .chain_si_i     (chain_si),
      .chain_shift_o  (chain_shift),
      .chain_capture_o(chain_capture),
      .chain_update_o (chain_update),
      .repair_ready_o (repair_ready)
  );

  obm_repair_fuse_model #(
      .WORDS(FUSE_WORDS),
      .AW   (FAW)
  ) u_fuse (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .addr_i  (fuse_addr),
      .read_i  (fuse_read),
      .rdata_o (fuse_rdata),
      .pgm_i   (fuse_pgm),
      .bit_i   (fuse_bit),
      .supply_i(fuse_supply)
  );

  // Memory ports driven by the testbench's own BIST steps
  logic [NUM_MEMS-1:0] mem_req = '0;
  logic [NUM_MEMS-1:0] mem_we = '0;
  logic [OBR_ADDR_W-1:0] mem_addr[NUM_MEMS];
  logic [MAX_W-1:0] mem_wdata[NUM_MEMS];
  logic [MAX_W-1:0] mem_rdata[NUM_MEMS];

  // One segment and one SRAM model with spares per memory
  logic [NUM_MEMS:0] link;
  logic [NUM_MEMS-1:0] seg_loaded;
  logic [1:0] seg_row_en[NUM_MEMS];
  logic [2*OBR_ADDR_W-1:0] seg_row_addr[NUM_MEMS];
  logic [1:0] seg_io_en[NUM_MEMS];
  logic [2*OBR_IO_W-1:0] seg_io_addr[NUM_MEMS];
  logic [NUM_MEMS-1:0] seg_changed;

  assign link[0]  = chain_so;
  assign chain_si = link[NUM_MEMS];

  for (genvar k = 0; k < NUM_MEMS; k++) begin : g_mem
    obm_repair_segment #(
        .DEPTH     (GEOM[k].depth),
        .WIDTH     (GEOM[k].width),
        .ROW_MUX   (GEOM[k].row_mux),
        .SPARE_ROWS(GEOM[k].spare_rows),
        .SPARE_IOS (GEOM[k].spare_ios)
    ) u_segment (
        .clk_i     (clk),
        .rst_ni    (seg_rst_n),
        .chain_si_i(link[k]),
        .chain_so_o(link[k+1]),
        .shift_i   (chain_shift),
        .capture_i (chain_capture),
        .update_i  (chain_update),
        .loaded_o  (seg_loaded[k]),
        .row_en_o  (seg_row_en[k]),
        .row_addr_o(seg_row_addr[k]),
        .io_en_o   (seg_io_en[k]),
        .io_addr_o (seg_io_addr[k])
    );

    obm_repair_sram_model #(
        .MEM       (k),
        .DEPTH     (GEOM[k].depth),
        .WIDTH     (GEOM[k].width),
        .ROW_MUX   (GEOM[k].row_mux),
        .SPARE_ROWS(GEOM[k].spare_rows),
        .SPARE_IOS (GEOM[k].spare_ios)
    ) u_sram (
        .clk_i     (clk),
        .req_i     (mem_req[k]),
        .we_i      (mem_we[k]),
        .addr_i    (mem_addr[k]),
        .wdata_i   (mem_wdata[k]),
        .rdata_o   (mem_rdata[k]),
        .loaded_i  (seg_loaded[k]),
        .row_en_i  (seg_row_en[k]),
        .row_addr_i(seg_row_addr[k]),
        .io_en_i   (seg_io_en[k]),
        .io_addr_i (seg_io_addr[k])
    );

    // Segment outputs change only at an update
    logic [48:0] outputs_q;
    always @(posedge clk) begin
      outputs_q <= {seg_loaded[k], seg_row_en[k], seg_row_addr[k], seg_io_en[k], seg_io_addr[k]};
    end
    assign seg_changed[k] = outputs_q !=
        {seg_loaded[k], seg_row_en[k], seg_row_addr[k], seg_io_en[k], seg_io_addr[k]};
  end

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned pin_errors = 0;
  string phase = "reset";

  function automatic void error(string text);
    errors++;
    if (errors <= 40) $display("[%0d] ERROR (%s): %s", cycle, phase, text);
    obm_tb_pkg::stop_at_error("TEST FAILED: stopped at the first error");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  function automatic void pin_error(string text);
    pin_errors++;
    if (pin_errors <= 20) $display("[%0d] ERROR (%s): %s", cycle, phase, text);
    obm_tb_pkg::stop_at_error("TEST FAILED: stopped at the first error");
  endfunction

  // Flush each line, so that a long gate-level run shows its progress through a pipe
  function automatic void progress(string text);
    $display("[%0d] %s", cycle, text);
    $fflush;
  endfunction

  // Chain strobes, fuse strobes and ready pins, every cycle
  int unsigned pin_checks = 0;
  int unsigned strobe_gap = 1000;
  logic chain_so_q = 1'b0;
  logic rst_q = 1'b0;
  logic seg_rst_q = 1'b0;
  logic ready_q = 1'b0;
  logic update_q = 1'b0;

  always @(posedge clk) begin
    int unsigned strobes;
    strobes = 32'(chain_shift) + 32'(chain_capture) + 32'(chain_update);
    pin_checks++;
    if (!rst_n) begin
      if (strobes != 0) pin_error("chain strobe high in block reset");
      if (fuse_read !== 1'b0 || fuse_pgm !== 1'b0 || fuse_supply !== 1'b0)
        pin_error(
            $sformatf(
            "fuse strobes read %b pgm %b supply %b in block reset", fuse_read, fuse_pgm, fuse_supply
            ));
      if (fs_ready !== 1'b0 || apb.pready !== 1'b0)
        pin_error($sformatf("fs_ready_o %b pready_o %b in block reset", fs_ready, apb.pready));
    end else begin
      if (strobes > 1) pin_error("more than one chain strobe high");
      if (strobes != 0 && strobe_gap < DIV)
        pin_error($sformatf("chain strobes %0d cycles apart, CHAIN_DIV %0d", strobe_gap, DIV));
      if (chain_shift && chain_so !== chain_so_q)
        pin_error("chain_so_o set less than two cycles before the edge that ends its shift strobe");
      if (!rst_q && repair_ready !== 1'b0)
        pin_error("repair_ready_o high in the first cycle after the block reset");
      if (rst_q && ready_q && repair_ready !== 1'b1)
        pin_error("repair_ready_o fell without a reset");
      if (fs_ready === 1'b1 && repair_ready !== 1'b1)
        pin_error("fs_ready_o high before the boot ended");
      if (fs_ready === 1'b1 && (strobes != 0 || fuse_read || fuse_supply))
        pin_error("fs_ready_o high while the loader drives the chain or the fuses");
    end
    if (seg_changed != 0 && !update_q && seg_rst_q && seg_rst_n)
      pin_error($sformatf("segment outputs changed without an update (%h)", seg_changed));
    strobe_gap <= strobes != 0 ? 1 : (strobe_gap < 1000 ? strobe_gap + 1 : strobe_gap);
    chain_so_q <= chain_so;
    rst_q <= rst_n;
    seg_rst_q <= seg_rst_n;
    ready_q <= repair_ready;
    update_q <= chain_update;
  end

  // Registered outputs hold still while the inputs change at the falling edge
  always @(posedge clk) begin
    logic ready_early;
    logic irq_early;
    logic rst_early;
    #1;
    ready_early = fs_ready;
    irq_early   = irq;
    rst_early   = rst_n;
    #(2 * HALF - 2);
    if (rst_early && rst_n && fs_ready !== ready_early)
      pin_error($sformatf("fs_ready_o changed from %b to %b within a cycle", ready_early, fs_ready
                ));
    if (rst_early && rst_n && irq !== irq_early)
      pin_error($sformatf("irq_o changed from %b to %b within a cycle", irq_early, irq));
  end

  // Shared test state
  obm_apb_host host;
  obr_ref ref_model;
  longint unsigned boot_cycles;

  function automatic obr_ref new_model();
    obr_geom_t geom_list[] = new[NUM_MEMS];
    obr_ref model;
    foreach (geom_list[k]) geom_list[k] = GEOM[k];
    model = new(NUM_MEMS, geom_list, NUM_SLOTS, FUSE_WORDS, DIV);
    return model;
  endfunction

  `include "obm_gl_repair_steps.svh"

  // Watchdog
  initial begin
    longint unsigned limit = 1_000_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("TEST FAILED: watchdog at cycle %0d in %s", cycle, phase);
    $finish;
  end

  initial begin
    for (int k = 0; k < NUM_MEMS; k++) begin
      mem_addr[k]  = '0;
      mem_wdata[k] = '0;
    end
    host = new(apb, HALF, "apb");
    host.idle();
    ref_model = new_model();
`ifdef OBM_GL_RTL
    $display("gl repair test: RTL of obm_repair_synth_top, NUM_SLOTS %0d", NUM_SLOTS);
`else
    $display("gl repair test: netlist of obm_repair_synth_top");
`endif
    $display("%0d memories, chain of %0d bits, %0d fuse words, %0d slots, CHAIN_DIV %0d", NUM_MEMS,
             CHAIN_LEN, FUSE_WORDS, NUM_SLOTS, DIV);
    run_flow();
    finish_test();
  end

endmodule
