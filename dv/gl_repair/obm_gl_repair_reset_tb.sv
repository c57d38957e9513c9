// Reset test of the repair netlist from an unknown state

`timescale 1ns / 1ps

module obm_gl_repair_reset_tb;

  // Build of obm_repair_synth_top in the layout
  localparam integer NUM_MEMS = 128;
  localparam integer MAX_W = 144;
  localparam integer FAW = 8;
  localparam integer HALF = 5;
  localparam integer BOOT_LIMIT = 56000;

  // Hold both resets for three cycles, then release the segments one cycle ahead of the block
  localparam integer RESET_CYCLES = 3;

  localparam [31:0] ID_VALUE = 32'h4F42_5231;
  localparam [12:0] REG_ID = 13'h000;
  localparam [12:0] REG_STATUS = 13'h010;
  localparam [12:0] REG_IRQ_STATUS = 13'h01C;
  localparam [12:0] REG_ERR_STATUS = 13'h024;
  localparam [12:0] REG_CHAIN_LOADS = 13'h044;
  localparam [12:0] REG_CHAIN_LEN = 13'h00C;
  localparam [12:0] REG_WINDOW = 13'h1000;

  reg clk = 1'b0;
  reg rst_n;
  reg seg_rst_n;
  reg fs_valid;
  reg [1:0] fs_kind;
  reg [6:0] fs_mem;
  reg [13:0] fs_addr;
  reg [MAX_W-1:0] fs_mask;
  reg psel;
  reg penable;
  reg pwrite;
  reg [12:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire fs_ready;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire [FAW-1:0] fuse_addr;
  wire fuse_read;
  wire fuse_pgm;
  wire [4:0] fuse_bit;
  wire fuse_supply;
  wire chain_so;
  wire chain_si;
  wire chain_shift;
  wire chain_capture;
  wire chain_update;
  wire repair_ready;

  always #(HALF) clk = ~clk;

  // Blank fuse array
  obm_repair_synth_top dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .fs_valid_i     (fs_valid),
      .fs_ready_o     (fs_ready),
      .fs_kind_i      (fs_kind),
      .fs_mem_i       (fs_mem),
      .fs_addr_i      (fs_addr),
      .fs_mask_i      (fs_mask),
      .psel_i         (psel),
      .penable_i      (penable),
      .pwrite_i       (pwrite),
      .paddr_i        (paddr),
      .pwdata_i       (pwdata),
      .pstrb_i        (pstrb),
      .pprot_i        (pprot),
      .prdata_o       (prdata),
      .pready_o       (pready),
      .pslverr_o      (pslverr),
      .irq_o          (irq),
      .fuse_addr_o    (fuse_addr),
      .fuse_read_o    (fuse_read),
      .fuse_rdata_i   (32'h0),
      .fuse_pgm_o     (fuse_pgm),
      .fuse_bit_o     (fuse_bit),
      .fuse_supply_o  (fuse_supply),
      .pgm_allow_i    (1'b0),
      .chain_so_o     (chain_so),
      .chain_si_i     (chain_si),
      .chain_shift_o  (chain_shift),
      .chain_capture_o(chain_capture),
      .chain_update_o (chain_update),
      .repair_ready_o (repair_ready)
  );

  // Geometry of obm_repair_synth_top, entry by entry
  function integer depth_of(input integer k);
    case (k % 16)
      0: depth_of = 64;
      1: depth_of = 96;
      2: depth_of = 128;
      3: depth_of = 200;
      4: depth_of = 256;
      5: depth_of = 512;
      6: depth_of = 640;
      7: depth_of = 1000;
      8: depth_of = 1024;
      9: depth_of = 2048;
      10: depth_of = 3000;
      11: depth_of = 4096;
      12: depth_of = 6000;
      13: depth_of = 8192;
      14: depth_of = 12000;
      default: depth_of = 16384;
    endcase
  endfunction

  function integer width_of(input integer k);
    case ((k + k / 16) % 9)
      0: width_of = 8;
      1: width_of = 13;
      2: width_of = 16;
      3: width_of = 32;
      4: width_of = 39;
      5: width_of = 64;
      6: width_of = 72;
      7: width_of = 100;
      default: width_of = 144;
    endcase
  endfunction

  function integer log2_of(input integer value);
    integer bits;
    begin
      bits = 0;
      while ((1 << bits) < value) bits = bits + 1;
      log2_of = bits;
    end
  endfunction

  // Segment length, 1 + rows x (1 + RB) + IOs x (1 + IB)
  function integer seg_len(input integer k);
    integer rows;
    integer ios;
    integer row_bits;
    begin
      rows = k % 4 == 3 ? (k / 4) % 3 : 2;
      ios = k % 4 == 3 ? (k / 12) % 3 : 2;
      row_bits = log2_of(depth_of(k) >> log2_of(1 << ((k / 2) % 4)));
      if (row_bits == 0) row_bits = 1;
      seg_len = 1 + rows * (1 + row_bits) + ios * (1 + log2_of(width_of(k)));
    end
  endfunction

  function integer chain_len(input integer dummy);
    integer k;
    begin
      chain_len = 0;
      for (k = 0; k < NUM_MEMS; k = k + 1) chain_len = chain_len + seg_len(k);
    end
  endfunction

  // Segment models on the chain, from the segment table of the interface specification
  wire [  NUM_MEMS:0] link;
  wire [NUM_MEMS-1:0] seg_loaded;
  wire [NUM_MEMS-1:0] seg_spares;

  assign link[0]  = chain_so;
  assign chain_si = link[NUM_MEMS];

  genvar k;
  generate
    for (k = 0; k < NUM_MEMS; k = k + 1) begin : g_seg
      localparam integer LEN = seg_len(k);
      reg [LEN-1:0] shift_q;
      reg [LEN-1:0] active_q;

      always @(posedge clk) begin
        if (!seg_rst_n) begin
          shift_q  <= {LEN{1'b0}};
          active_q <= {LEN{1'b0}};
        end else if (chain_update) begin
          active_q <= shift_q | 1;
        end else if (chain_capture) begin
          shift_q <= active_q;
        end else if (chain_shift) begin
          shift_q <= {link[k], shift_q} >> 1;
        end
      end

      assign link[k+1] = shift_q[0];
      assign seg_loaded[k] = active_q[0];
      assign seg_spares[k] = |(active_q >> 1);
    end
  endgenerate

  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;
  integer after = 0;
  integer boot_end = 0;
  integer shifts = 0;
  integer captures = 0;
  integer updates = 0;
  integer fuse_reads = 0;
  reg released = 1'b0;
  reg fuse_read_q = 1'b0;

  task check(input ok, input [8*96-1:0] text);
    begin
      checks = checks + 1;
      if (!ok) begin
        errors = errors + 1;
        if (errors <= 40 && released) $display("ERROR %0d cycles after release: %0s", after, text);
        else if (errors <= 40) $display("ERROR reset cycle %0d: %0s", cycle, text);
      end
    end
  endtask

  // Check that every control output is known
  task check_known;
    begin
      check(!$isunknown(fs_ready), "fs_ready_o unknown");
      check(!$isunknown(pready), "pready_o unknown");
      check(!$isunknown(pslverr), "pslverr_o unknown");
      check(!$isunknown(irq), "irq_o unknown");
      check(!$isunknown({fuse_read, fuse_pgm, fuse_supply}), "fuse strobe unknown");
      check(!$isunknown({chain_shift, chain_capture, chain_update}), "chain strobe unknown");
      check(!$isunknown(repair_ready), "repair_ready_o unknown");
      if (errors > 0 && errors <= 40 && $isunknown(
              {
                fs_ready,
                pready,
                pslverr,
                irq,
                fuse_read,
                fuse_pgm,
                fuse_supply,
                chain_shift,
                chain_capture,
                chain_update,
                repair_ready
              }
          ))
        $display(
            "  fs_ready %b pready %b pslverr %b irq %b fuse %b%b%b chain %b%b%b repair_ready %b",
            fs_ready,
            pready,
            pslverr,
            irq,
            fuse_read,
            fuse_pgm,
            fuse_supply,
            chain_shift,
            chain_capture,
            chain_update,
            repair_ready
        );
    end
  endtask

  // Sample every output just before the rising edge
  always @(negedge clk) begin
    #(HALF - 1);
    if (!rst_n) begin
      check(pready === 1'b0 && fs_ready === 1'b0, "pready_o or fs_ready_o not low in reset");
      check({fuse_read, fuse_pgm, fuse_supply} === 3'b000, "fuse strobe not low in reset");
      check({chain_shift, chain_capture, chain_update} === 3'b000, "chain strobe not low in reset");
      check(pslverr === 1'b0 && irq === 1'b0 && repair_ready === 1'b0,
            "pslverr_o, irq_o or repair_ready_o not low in reset");
    end else if (released) begin
      check_known;
      check(fuse_pgm === 1'b0 && fuse_supply === 1'b0, "program strobe or supply high");
      check((chain_shift + chain_capture + chain_update) <= 1, "more than one chain strobe high");
      if (chain_shift === 1'b1) check(!$isunknown(chain_so), "chain_so_o unknown at a shift");
      if (fuse_read === 1'b1) check(!$isunknown(fuse_addr), "fuse_addr_o unknown at a read");
      check(irq === 1'b0, "irq_o high with every interrupt disabled");
      if (boot_end == 0) begin
        check(fs_ready === 1'b0 || repair_ready === 1'b1, "fs_ready_o high before the boot ended");
        if (repair_ready === 1'b1) begin
          boot_end = after;
          $display(
              "repair_ready_o rose %0d cycles after release, %0d shifts, %0d captures, %0d updates, %0d fuse reads",
              after, shifts, captures, updates, fuse_reads);
        end
      end else begin
        check(repair_ready === 1'b1, "repair_ready_o fell after the boot");
      end
      shifts = shifts + (chain_shift === 1'b1);
      captures = captures + (chain_capture === 1'b1);
      updates = updates + (chain_update === 1'b1);
      fuse_reads = fuse_reads + (fuse_read === 1'b1 && fuse_read_q !== 1'b1);
      fuse_read_q = fuse_read;
    end
  end

  // APB read, called just after a falling edge, returns the access-phase cycles with PREADY low
  task apb_read(input [12:0] addr, output [31:0] data, output error, output integer waits);
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = 1'b0;
      paddr = addr;
      @(negedge clk);
      after   = after + 1;
      penable = 1'b1;
      waits   = 0;
      #(HALF - 1);
      while (pready !== 1'b1 && waits < 100) begin
        waits = waits + 1;
        @(negedge clk);
        after = after + 1;
        #(HALF - 1);
      end
      data  = prdata;
      error = pslverr;
      @(negedge clk);
      after = after + 1;
      psel = 1'b0;
      penable = 1'b0;
      paddr = 13'h0;
    end
  endtask

  // Read a register and compare it under a mask, with one wait state and no error
  task read_check(input [12:0] addr, input [31:0] expected, input [31:0] mask,
                  input [8*32-1:0] name);
    reg [31:0] data;
    reg error;
    integer waits;
    begin
      apb_read(addr, data, error, waits);
      $display("%0s reads %h, %0d wait states, PSLVERR %b, %0d cycles after release", name, data,
               waits, error, after);
      check(
          waits == (addr >= REG_WINDOW ? waits : 1) && error === 1'b0 &&
                (data & mask) === (expected & mask),
          name);
      if (addr >= REG_WINDOW) check(waits >= 2 && waits <= 4, "window read wait states");
    end
  endtask

  initial begin
    integer n;
    integer len;
    reg [31:0] data;
    reg error;
    integer waits;

    // Assert both resets from time 0 with the inputs idle
    rst_n = 1'b0;
    seg_rst_n = 1'b0;
    fs_valid = 1'b0;
    fs_kind = 2'd0;
    fs_mem = 7'd0;
    fs_addr = 14'd0;
    fs_mask = {MAX_W{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 13'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'b001;
    len = chain_len(0);
    $display("gl reset repair: netlist of obm_repair_synth_top from X, chain of %0d bits", len);

    // Check the strobes and ready pins before the first clock edge
    #1;
    check({fuse_read, fuse_pgm, fuse_supply} === 3'b000, "fuse strobe not low at power-up");
    check({chain_shift, chain_capture, chain_update} === 3'b000,
          "chain strobe not low at power-up");
    check(pready === 1'b0 && fs_ready === 1'b0, "pready_o or fs_ready_o not low at power-up");
    $display("power-up: fuse %b%b%b chain %b%b%b pready_o %b fs_ready_o %b repair_ready_o %b",
             fuse_read, fuse_pgm, fuse_supply, chain_shift, chain_capture, chain_update, pready,
             fs_ready, repair_ready);

    // Hold both resets, then release the segments and, one cycle later, the block
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(negedge clk);
    seg_rst_n = 1'b1;
    @(negedge clk);
    cycle = cycle + 1;

    // Read ID in the first cycle after release, then STATUS in the boot
    rst_n = 1'b1;
    released = 1'b1;
    after = 1;
    apb_read(REG_ID, data, error, waits);
    $display("ID read from the first cycle after release: %h, %0d wait states, PSLVERR %b", data,
             waits, error);
    check(waits == 1 && error === 1'b0 && data === ID_VALUE, "ID read in the first cycle");
    read_check(REG_STATUS, 32'h0000_0000, 32'h0000_1F1F, "STATUS in the boot");
    read_check(REG_CHAIN_LEN, len, 32'hFFFF_FFFF, "CHAIN_LEN in the boot");

    // Wait for the end of the boot
    while (boot_end == 0 && after < BOOT_LIMIT) begin
      @(negedge clk);
      after = after + 1;
      if (after % 5000 == 0) begin
        $display("%0d cycles after release: %0d shifts, %0d fuse reads", after, shifts, fuse_reads);
        $fflush;
      end
    end
    check(boot_end != 0, "repair_ready_o never rose");
    check(shifts == 2 * (len + 8) && captures == 1 && updates == 1 && fuse_reads == 256,
          "chain pass or fuse read count");

    // Every segment loaded with no spare, as blank fuses give
    for (n = 0; n < NUM_MEMS; n = n + 1) begin
      check(seg_loaded[n] === 1'b1 && seg_spares[n] === 1'b0, "segment not loaded empty");
    end

    // Registers and the table after the boot
    read_check(REG_STATUS, 32'h0000_0009, 32'hFFFF_1F1F, "STATUS after the boot");
    read_check(REG_IRQ_STATUS, 32'h0000_0001, 32'hFFFF_FFFF, "IRQ_STATUS after the boot");
    read_check(REG_ERR_STATUS, 32'h0000_0000, 32'hFFFF_FFFF, "ERR_STATUS after the boot");
    read_check(REG_CHAIN_LOADS, 32'h0000_0001, 32'hFFFF_FFFF, "CHAIN_LOADS after the boot");
    read_check(REG_WINDOW, 32'h0000_0000, 32'h0000_0007, "memory 0 STATE after the boot");
    read_check(REG_WINDOW + 13'd32 * 13'd127 + 13'h10, 32'h0000_0000, 32'h8000_0000,
               "memory 127 IO1 after the boot");
    repeat (4) begin
      @(negedge clk);
      after = after + 1;
    end

    $display("checks %0d, errors %0d, %0d cycles after release", checks, errors, after);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
