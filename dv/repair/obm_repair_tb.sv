// Repair block top-level testbench

`include "obm_apb_host.svh"

module obm_repair_tb #(
    parameter int unsigned CONFIG = 0,
    parameter int unsigned CHAIN_DIV = 0
);
  import obm_repair_pkg::*;
  import obm_repair_ref_pkg::*;

  // Build configurations
  localparam int unsigned NUM_MEMS = CONFIG != 0 ? 128 : 6;
  localparam int unsigned NUM_SLOTS = CONFIG != 0 ? 8 : 2;
  localparam int unsigned FUSE_WORDS = CONFIG != 0 ? 256 : 16;
  localparam int unsigned DIV = CHAIN_DIV != 0 ? CHAIN_DIV : CONFIG != 0 ? 4 : 2;
  localparam int unsigned FAW = obr_log2(FUSE_WORDS);
  localparam int unsigned HALF = 5;

  // Memory shapes, the last memory of the small build has no spare and a 1-bit segment
  localparam obr_geom_t SHAPE0 = '{
      depth: 1024,
      width: 32,
      row_mux: 4,
      spare_rows: 2,
      spare_ios: 2
  };
  localparam obr_geom_t SHAPE1 = '{
      depth: 64,
      width: 8,
      row_mux: 1,
      spare_rows: 1,
      spare_ios: 1
  };
  localparam obr_geom_t SHAPE2 = '{
      depth: 16384,
      width: 144,
      row_mux: 8,
      spare_rows: 2,
      spare_ios: 2
  };
  localparam obr_geom_t SHAPE3 = '{
      depth: 96,
      width: 13,
      row_mux: 2,
      spare_rows: 0,
      spare_ios: 2
  };
  localparam obr_geom_t SHAPE4 = '{
      depth: 128,
      width: 16,
      row_mux: 2,
      spare_rows: 2,
      spare_ios: 0
  };
  localparam obr_geom_t SHAPE5 = '{
      depth: 64,
      width: 8,
      row_mux: 1,
      spare_rows: 0,
      spare_ios: 0
  };
  localparam obr_geom_t SHAPE6 = '{
      depth: 4096,
      width: 72,
      row_mux: 8,
      spare_rows: 1,
      spare_ios: 2
  };
  localparam obr_geom_t SHAPE7 = '{
      depth: 512,
      width: 39,
      row_mux: 2,
      spare_rows: 2,
      spare_ios: 1
  };

  // Small build of six memories, and 128 memories in the order of the fuse image generator
  localparam obr_geom_table_t GEOM_SMALL = '{
      0: SHAPE0,
      1: SHAPE1,
      2: SHAPE2,
      3: SHAPE3,
      4: SHAPE4,
      5: SHAPE5,
      default: SHAPE0
  };
  localparam obr_geom_table_t GEOM_BIG = '{
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE7,
      SHAPE4,
      SHAPE1,
      SHAPE6,
      SHAPE3,
      SHAPE0,
      SHAPE5,
      SHAPE2
  };
  // Longest segment of all, 49 bits, on every memory
  localparam obr_geom_t SHAPE_LONGEST = '{
      depth: 16384,
      width: 144,
      row_mux: 1,
      spare_rows: 2,
      spare_ios: 2
  };
  localparam obr_geom_table_t GEOM_LONGEST = '{default: SHAPE_LONGEST};
  localparam obr_geom_table_t GEOM = CONFIG == 2 ? GEOM_LONGEST : CONFIG == 1 ? GEOM_BIG : GEOM_SMALL;
  localparam int unsigned MAX_W = obr_max_width(GEOM, NUM_MEMS);
  localparam int unsigned CHAIN_LEN = obr_chain_len(GEOM, NUM_MEMS);

  // Clock, resets and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic [NUM_MEMS-1:0] seg_rst_n = '0;
  logic pgm_allow = 1'b1;
  int unsigned deny_at = '1;
  logic deny_hit = 1'b0;
  longint unsigned cycle = 0;
  string test_name;

  always #(HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Withdraw pgm_allow_i once the fuse macro has taken a set number of pulses
  always @(negedge clk) begin
    if (u_fuse.pulses >= deny_at) deny_hit <= 1'b1;
  end

  // Fail stream
  logic fs_valid = 1'b0;
  logic fs_ready;
  logic [1:0] fs_kind = '0;
  logic [6:0] fs_mem = '0;
  logic [13:0] fs_addr = '0;
  logic [MAX_W-1:0] fs_mask = '0;

  // APB
  obm_apb_if apb (.clk(clk));
  logic irq;

  // Fuse macro pins
  logic [FAW-1:0] fuse_addr;
  logic fuse_read;
  logic [31:0] fuse_rdata;
  logic fuse_pgm;
  logic [4:0] fuse_bit;
  logic fuse_supply;

  // Chain pins
  logic chain_so;
  logic chain_si;
  logic chain_shift;
  logic chain_capture;
  logic chain_update;
  logic repair_ready;

  obm_repair_top #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM(GEOM),
      .NUM_SLOTS(NUM_SLOTS),
      .FUSE_WORDS(FUSE_WORDS),
      .CHAIN_DIV(DIV)
  ) u_top (
      .clk_i(clk),
      .rst_ni(rst_n),
      .fs_valid_i(fs_valid),
      .fs_ready_o(fs_ready),
      .fs_kind_i(fs_kind),
      .fs_mem_i(fs_mem),
      .fs_addr_i(fs_addr),
      .fs_mask_i(fs_mask),
      .psel_i(apb.psel),
      .penable_i(apb.penable),
      .pwrite_i(apb.pwrite),
      .paddr_i(apb.paddr[12:0]),
      .pwdata_i(apb.pwdata),
      .pstrb_i(apb.pstrb),
      .pprot_i(apb.pprot),
      .prdata_o(apb.prdata),
      .pready_o(apb.pready),
      .pslverr_o(apb.pslverr),
      .irq_o(irq),
      .fuse_addr_o(fuse_addr),
      .fuse_read_o(fuse_read),
      .fuse_rdata_i(fuse_rdata),
      .fuse_pgm_o(fuse_pgm),
      .fuse_bit_o(fuse_bit),
      .fuse_supply_o(fuse_supply),
      .pgm_allow_i(pgm_allow && !deny_hit),
      .chain_so_o(chain_so),
      .chain_si_i(chain_si),
      .chain_shift_o(chain_shift),
      .chain_capture_o(chain_capture),
      .chain_update_o(chain_update),
      .repair_ready_o(repair_ready)
  );

  obm_repair_fuse_model #(
      .WORDS(FUSE_WORDS),
      .AW(FAW)
  ) u_fuse (
      .clk_i(clk),
      .rst_ni(rst_n),
      .addr_i(fuse_addr),
      .read_i(fuse_read),
      .rdata_o(fuse_rdata),
      .pgm_i(fuse_pgm),
      .bit_i(fuse_bit),
      .supply_i(fuse_supply)
  );

  // Chain faults: 0 none, 1 broken, 2 stuck at 0, 3 stuck at 1, 4 one bit longer, 5 one bit
  // shorter (the last segment, one bit long, is bypassed)
  int unsigned chain_fault = 0;
  int unsigned break_at = 0;
  logic [NUM_MEMS:0] link;
  logic broken_bit = 1'b0;
  logic extra_bit = 1'b0;

  always @(posedge clk) begin
    broken_bit <= 1'($urandom);
    if (chain_shift) extra_bit <= link[NUM_MEMS];
  end

  assign link[0] = chain_so;
  always_comb begin
    case (chain_fault)
      2: chain_si = 1'b0;
      3: chain_si = 1'b1;
      4: chain_si = extra_bit;
      5: chain_si = link[NUM_MEMS-1];
      default: chain_si = link[NUM_MEMS];
    endcase
  end

  // Segments and their outputs
  logic [NUM_MEMS-1:0] seg_loaded;
  logic [1:0] seg_row_en[NUM_MEMS];
  logic [27:0] seg_row_addr[NUM_MEMS];
  logic [1:0] seg_io_en[NUM_MEMS];
  logic [15:0] seg_io_addr[NUM_MEMS];

  for (genvar k = 0; k < NUM_MEMS; k++) begin : g_seg
    logic seg_si;
    assign seg_si = chain_fault == 1 && break_at == k ? broken_bit : link[k];

    obm_repair_segment #(
        .DEPTH(GEOM[k].depth),
        .WIDTH(GEOM[k].width),
        .ROW_MUX(GEOM[k].row_mux),
        .SPARE_ROWS(GEOM[k].spare_rows),
        .SPARE_IOS(GEOM[k].spare_ios)
    ) u_seg (
        .clk_i(clk),
        .rst_ni(seg_rst_n[k]),
        .chain_si_i(seg_si),
        .chain_so_o(link[k+1]),
        .shift_i(chain_shift),
        .capture_i(chain_capture),
        .update_i(chain_update),
        .loaded_o(seg_loaded[k]),
        .row_en_o(seg_row_en[k]),
        .row_addr_o(seg_row_addr[k]),
        .io_en_o(seg_io_en[k]),
        .io_addr_o(seg_io_addr[k])
    );
  end

  // Watch the segments' outputs for a change in mid-shift
  logic [NUM_MEMS-1:0] seg_out_changed;
  for (genvar k = 0; k < NUM_MEMS; k++) begin : g_watch
    logic [48:0] outputs_q;
    always @(posedge clk) begin
      outputs_q <= {seg_loaded[k], seg_row_en[k], seg_row_addr[k], seg_io_en[k], seg_io_addr[k]};
    end
    assign seg_out_changed[k] = outputs_q !=
        {seg_loaded[k], seg_row_en[k], seg_row_addr[k], seg_io_en[k], seg_io_addr[k]};
  end

  // Cycle of the last update strobe
  longint unsigned last_update_cycle = 0;
  always @(posedge clk) begin
    if (chain_update) last_update_cycle <= cycle;
  end

  // Strobes and stream checks every cycle
  int unsigned strobe_errors = 0;
  int unsigned strobe_gap = 1000;
  int unsigned pass_shifts = 0;
  int unsigned pass_gap_min = 1000;
  int unsigned pass_gap_max = 0;
  bit check_shift_rate = 1'b0;
  logic update_q = 1'b0;
  logic chain_so_q = 1'b0;
  int unsigned so_stable = 0;
  int unsigned so_setup_min = 1000;
  bit window_read_seen = 1'b0;
  int unsigned late_window = 0;
  int unsigned late_short = 0;
  logic seg_rst_q = 1'b0;
  logic rst_q = 1'b1;
  logic ready_q = 1'b0;
  logic irq_mid = 1'b0;
  logic fuse_read_q = 1'b0;
  int unsigned boot_reads = 0;
  longint unsigned last_take_cycle = 0;
  longint unsigned last_write_cycle = 0;
  longint unsigned last_fuse_cycle = 0;
  logic fuse_supply_q = 1'b0;
  int pulse_bit_q = -1;
  logic [FAW-1:0] pulse_word_q = '0;

  initial check_shift_rate = $test$plusargs("shift_rate");

  // Mark the chain image bits that lie in a segment of fewer than four bits, last memory first
  bit short_bit[CHAIN_LEN];
  initial begin
    int unsigned position = 0;
    for (int k = NUM_MEMS - 1; k >= 0; k--) begin
      for (int unsigned b = 0; b < obr_seg_len(GEOM[k]); b++) begin
        short_bit[position] = obr_seg_len(GEOM[k]) < 4;
        position++;
      end
    end
  end

  function automatic bit short_at(int position);
    return position >= 0 && position < int'(CHAIN_LEN) && short_bit[position];
  endfunction

  // A shift borders a short segment when the bit it moves out or in, or the bit of the shift
  // before on the same side, lies in one. Shift 1 of a pass moves out image bit 0 and moves in
  // the first marker bit.
  function automatic bit next_to_short(int unsigned index);
    int out_bit = int'(index) - 1;
    int in_bit = int'(index) - 1 - int'(OBR_MARKER_W);
    return short_at(out_bit) || short_at(out_bit - 1) || short_at(in_bit) || short_at(in_bit - 1);
  endfunction

  // Table-window read without an error in its access phase
  logic window_read;
  assign window_read = apb.psel && apb.penable && !apb.pwrite && apb.paddr[12] &&
      int'(apb.paddr[11:5]) < NUM_MEMS && apb.paddr[4:0] < 5'h14 && apb.paddr[1:0] == 2'b00;

  function automatic void strobe_error(string text);
    strobe_errors++;
    $display("[%0d] ERROR: %s", cycle, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at the first error", test_name));
  endfunction

  // Fuse pins low in reset from power-up, before the first clock edge
  initial begin
    #1;
    if (fuse_read !== 1'b0 || fuse_pgm !== 1'b0 || fuse_supply !== 1'b0)
      strobe_error("fuse strobes not low at power-up");
    if (fs_ready !== 1'b0 || apb.pready !== 1'b0)
      strobe_error($sformatf("fs_ready_o %b pready_o %b at power-up", fs_ready, apb.pready));
  end

  // Sample irq_o in mid-cycle, a registered output never changes there
  always @(negedge clk) irq_mid <= irq;

  always @(posedge clk) begin
    logic any_strobe;
    int unsigned so_run;
    int unsigned index;
    any_strobe = chain_shift || chain_capture || chain_update;

    // Chain strobes
    if (rst_n && $countones({chain_shift, chain_capture, chain_update}) > 1)
      strobe_error("more than one chain strobe high");
    if (any_strobe && strobe_gap < DIV && rst_n)
      strobe_error($sformatf("chain strobes %0d cycles apart, CHAIN_DIV %0d", strobe_gap, DIV));
    if (any_strobe && !rst_n && !rst_q) strobe_error("chain strobe high in block reset");

    // Setup of chain_so_o, counted in cycles of its present value up to the strobe
    so_run = chain_so === chain_so_q ? so_stable + 1 : 1;
    if (DIV == 1 && rst_n && chain_so !== chain_so_q && !chain_shift)
      strobe_error("chain_so_o changed in a cycle without a shift strobe, CHAIN_DIV 1");
    if (DIV > 1 && chain_shift && rst_n && so_run < 2)
      strobe_error("chain_so_o not set two cycles before the edge that ends its shift strobe");
    if (chain_shift && rst_n && so_run < so_setup_min) so_setup_min = so_run;
    so_stable  <= so_run;
    chain_so_q <= chain_so;

    // Shift rate within a pass of L + 8 shifts
    if (!rst_n || chain_capture) pass_shifts <= 0;
    else if (chain_shift) begin
      index = pass_shifts == CHAIN_LEN + 8 ? 1 : pass_shifts + 1;
      pass_shifts <= index;
      if (index > 1) begin
        if (strobe_gap < pass_gap_min) pass_gap_min = strobe_gap;
        if (strobe_gap > pass_gap_max) pass_gap_max = strobe_gap;

        // At CHAIN_DIV 2 the bit follows the shift before at its edge, late shifts included
        if (DIV == 2 && so_run < strobe_gap)
          strobe_error($sformatf("chain_so_o of shift %0d not set at the edge that ends the shift before",
                                 index));

        // Late only across a window read or next to a short segment, never early
        if (strobe_gap > DIV && window_read_seen) late_window++;
        else if (strobe_gap > DIV && next_to_short(index)) late_short++;
        if (check_shift_rate && (strobe_gap < DIV || (strobe_gap > DIV && !window_read_seen &&
                                                      !next_to_short(index))))
          strobe_error($sformatf("shift %0d of a pass came %0d cycles after the one before, CHAIN_DIV %0d",
                                 index, strobe_gap, DIV));
      end
    end
    strobe_gap <= any_strobe ? 1 : (strobe_gap < 1000 ? strobe_gap + 1 : strobe_gap);

    // Window reads since the last shift, its own cycle left out
    if (!rst_n || chain_shift) window_read_seen <= 1'b0;
    else if (window_read) window_read_seen <= 1'b1;

    // Ports in reset and in the boot
    if (!rst_n && (fs_ready !== 1'b0 || apb.pready !== 1'b0))
      strobe_error($sformatf("fs_ready_o %b pready_o %b in reset", fs_ready, apb.pready));
    if (!rst_n && (fuse_read !== 1'b0 || fuse_pgm !== 1'b0 || fuse_supply !== 1'b0))
      strobe_error($sformatf("fuse strobes read %b pgm %b supply %b in reset", fuse_read, fuse_pgm,
                             fuse_supply));
    if (rst_n && !rst_q && repair_ready !== 1'b0)
      strobe_error("repair_ready_o high in the first cycle after a block reset");
    if (rst_n && rst_q && ready_q && !repair_ready) strobe_error("repair_ready_o fell without a reset");
    if (rst_n && fs_ready && !repair_ready) strobe_error("fs_ready_o high before the boot ended");
    if (rst_n && fs_ready && (any_strobe || fuse_read || fuse_supply))
      strobe_error("fs_ready_o high while the loader drives the chain or the fuses");
    if (irq !== irq_mid && cycle > 0) strobe_error("irq_o changed between clock edges");

    // Boot reads every fuse word from 0 upward
    if (!rst_n) boot_reads <= 0;
    else if (!repair_ready && fuse_read && !fuse_read_q) begin
      if (int'(fuse_addr) != boot_reads)
        strobe_error($sformatf("boot read word %0d, word %0d expected", fuse_addr, boot_reads));
      boot_reads <= boot_reads + 1;
    end
    if (rst_n && repair_ready && !ready_q && rst_q && boot_reads != FUSE_WORDS)
      strobe_error($sformatf("boot read %0d fuse words, %0d expected", boot_reads, FUSE_WORDS));
    fuse_read_q <= fuse_read;

    // Pulses of one word rise in bit order between two reads
    if (!rst_n || (fuse_read && !fuse_read_q)) pulse_bit_q <= -1;
    else if (fuse_supply && !fuse_supply_q) begin
      if (fuse_addr == pulse_word_q && int'(fuse_bit) <= pulse_bit_q)
        strobe_error($sformatf("pulse of bit %0d of word %0d after bit %0d without a read between",
                               fuse_bit, fuse_addr, pulse_bit_q));
      pulse_bit_q  <= int'(fuse_bit);
      pulse_word_q <= fuse_addr;
    end
    fuse_supply_q <= fuse_supply;
    if (fuse_read || fuse_supply) last_fuse_cycle <= cycle;

    // Edges of the last record taken and the last APB write
    if (rst_n && fs_valid && fs_ready) last_take_cycle <= cycle;
    if (rst_n && apb.psel && apb.penable && apb.pwrite && apb.pready) last_write_cycle <= cycle;

    update_q  <= chain_update;
    seg_rst_q <= &seg_rst_n;
    rst_q     <= rst_n;
    ready_q   <= repair_ready;
    if (seg_out_changed != 0 && !update_q && seg_rst_q && &seg_rst_n)
      strobe_error("segment outputs changed without an update");
  end

  // Shared test state
  obm_apb_host host;
  obr_ref ref_model;
  int unsigned errors = 0;
  longint unsigned boot_cycles;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR: %s", cycle, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at the first error", test_name));
  endfunction

  function automatic void progress(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // Geometry table as the model takes it
  function automatic obr_ref new_model();
    obr_geom_t geom_list[] = new[NUM_MEMS];
    obr_ref model;
    foreach (geom_list[k]) geom_list[k] = GEOM[k];
    model = new(NUM_MEMS, geom_list, NUM_SLOTS, FUSE_WORDS, DIV);
    return model;
  endfunction

  `include "obm_repair_tb_util.svh"
  `include "obm_repair_tests.svh"

  // Watchdog
  initial begin
    longint unsigned limit = 2000000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("TEST FAILED: %s watchdog at cycle %0d", test_name, cycle);
    $finish;
  end

  initial begin
    host = new(apb, HALF, "apb");
    host.idle();
    ref_model = new_model();
    if (!$value$plusargs("test=%s", test_name)) test_name = "boot";
    $display("%s: %0d memories, chain of %0d bits, %0d fuse words", test_name, NUM_MEMS, CHAIN_LEN,
             FUSE_WORDS);
    run_test(test_name);
    finish_test();
  end

endmodule
