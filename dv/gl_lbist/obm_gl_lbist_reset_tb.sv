// Reset test of the logic BIST netlist from an unknown state

`timescale 1ns / 1ps

module obm_gl_lbist_reset_tb;

  // Build of obm_lbist_top in the layout
  localparam integer NUM_CHAINS = 256;
  localparam integer HALF = 5;

  // Reset length, and cycles after it with the core side at mission values
  localparam integer RESET_CYCLES = 4;
  localparam integer QUIET_CYCLES = 24;

  // Short session on a core whose chains give only zeros, so every signature is 0
  localparam integer SHIFT_LEN = 8;
  localparam integer PATTERNS = 4;
  localparam integer SETTLE = 8;
  localparam integer SESSION_CYCLES = SETTLE + PATTERNS * (SHIFT_LEN + 2 + 1 + 2) + SHIFT_LEN + 2 +
      8 + SETTLE;
  localparam integer SESSION_LIMIT = 400;

  localparam [31:0] ID_VALUE = 32'h4F42_4C31;
  localparam [31:0] CAPS0_VALUE = 32'h0808_8100;
  localparam [31:0] CAPS1_VALUE = 32'h4040_0400;
  localparam [31:0] CFG_VALUE = 32'h0001_2210;
  localparam [31:0] TIMING_VALUE = 32'h0400_0808;
  localparam [63:0] SEED_VALUE = 64'hF39C_C060_5CED_C835;

  localparam [11:0] REG_ID = 12'h000;
  localparam [11:0] REG_CAPS0 = 12'h004;
  localparam [11:0] REG_CAPS1 = 12'h008;
  localparam [11:0] REG_CTRL = 12'h00C;
  localparam [11:0] REG_STATUS = 12'h010;
  localparam [11:0] REG_CFG = 12'h014;
  localparam [11:0] REG_SHIFT_LEN = 12'h018;
  localparam [11:0] REG_PATTERNS = 12'h01C;
  localparam [11:0] REG_INTERVAL = 12'h020;
  localparam [11:0] REG_TIMING = 12'h024;
  localparam [11:0] REG_STREAM_TIMEOUT = 12'h028;
  localparam [11:0] REG_IRQ_STATUS = 12'h02C;
  localparam [11:0] REG_IRQ_ENABLE = 12'h030;
  localparam [11:0] REG_APPLIED = 12'h034;
  localparam [11:0] REG_CYCLES = 12'h038;
  localparam [11:0] REG_CHECKPOINTS = 12'h03C;
  localparam [11:0] REG_SESSIONS = 12'h040;
  localparam [11:0] REG_FAILS = 12'h044;
  localparam [11:0] REG_ABORTS = 12'h048;
  localparam [11:0] REG_SEED = 12'h050;
  localparam [11:0] REG_FAIL_SIG = 12'h060;
  localparam [11:0] REG_MASK = 12'h080;
  localparam [11:0] REG_EXP_SIG = 12'h100;

  reg clk = 1'b0;
  reg rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [11:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  reg start;
  reg abort;
  reg cut_ack;
  reg [NUM_CHAINS-1:0] chain_so;
  reg pd_valid;
  reg [31:0] pd_data;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire irq;
  wire done;
  wire pass;
  wire cut_req;
  wire test_mode;
  wire cut_rst_n;
  wire cut_clk_en;
  wire scan_en;
  wire [NUM_CHAINS-1:0] chain_si;
  wire pd_ready;

  always #(HALF) clk = ~clk;

  obm_lbist_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (psel),
      .penable_i   (penable),
      .pwrite_i    (pwrite),
      .paddr_i     (paddr),
      .pwdata_i    (pwdata),
      .pstrb_i     (pstrb),
      .pprot_i     (pprot),
      .prdata_o    (prdata),
      .pready_o    (pready),
      .pslverr_o   (pslverr),
      .irq_o       (irq),
      .start_i     (start),
      .abort_i     (abort),
      .done_o      (done),
      .pass_o      (pass),
      .cut_req_o   (cut_req),
      .cut_ack_i   (cut_ack),
      .test_mode_o (test_mode),
      .cut_rst_no  (cut_rst_n),
      .cut_clk_en_o(cut_clk_en),
      .scan_en_o   (scan_en),
      .chain_si_o  (chain_si),
      .chain_so_i  (chain_so),
      .pd_valid_i  (pd_valid),
      .pd_ready_o  (pd_ready),
      .pd_data_i   (pd_data)
  );

  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;
  integer after = 0;
  integer edges = 0;
  reg released = 1'b0;
  reg quiet = 1'b1;
  reg in_session = 1'b0;
  integer session_start = -1;
  integer session_end = -1;
  integer shifts = 0;
  integer unknown_si = 0;

  task check(input ok, input [8*100-1:0] text);
    begin
      checks = checks + 1;
      if (!ok) begin
        errors = errors + 1;
        if (errors <= 40 && released) $display("ERROR %0d cycles after release: %0s", after, text);
        else if (errors <= 40) $display("ERROR reset cycle %0d: %0s", cycle, text);
      end
    end
  endtask

  task show_outputs;
    begin
      $display(
          "  pready %b pslverr %b irq %b done %b pass %b cut_req %b test_mode %b cut_rst_n %b clk_en %b scan_en %b pd_ready %b chain_si %0s",
          pready, pslverr, irq, done, pass, cut_req, test_mode, cut_rst_n, cut_clk_en, scan_en,
          pd_ready,
          chain_si === {NUM_CHAINS{1'b0}} ? "0" : ((^chain_si) === 1'bx ? "unknown" : "not 0"));
    end
  endtask

  // Check that every control output is known. A reduction XOR stands in for $isunknown, which
  // Icarus Verilog 13 now and then reports true for a concatenation of known wires.
  task check_known;
    begin
      check((^{pready, pslverr, irq, done, pass}) !== 1'bx, "APB or status output unknown");
      check((^{cut_req, test_mode, cut_rst_n, cut_clk_en, scan_en}) !== 1'bx,
            "core control output unknown");
      check((^pd_ready) !== 1'bx, "pd_ready_o unknown");
      if ((^{pready, pslverr, irq, done, pass, cut_req, test_mode, cut_rst_n, cut_clk_en, scan_en,
             pd_ready}) === 1'bx && errors <= 40)
        show_outputs;
    end
  endtask

  // Check the core side at its mission values
  task check_mission(input [8*40-1:0] when);
    begin
      check(
          cut_req === 1'b0 && test_mode === 1'b0 && cut_rst_n === 1'b1 &&
                cut_clk_en === 1'b1 && scan_en === 1'b0,
          when);
      check(chain_si === {NUM_CHAINS{1'b0}}, when);
      if (errors > 0 && errors <= 40 && !(cut_req === 1'b0 && test_mode === 1'b0 &&
                                          cut_rst_n === 1'b1 && cut_clk_en === 1'b1 &&
                                          scan_en === 1'b0 && chain_si === {NUM_CHAINS{1'b0}}))
        show_outputs;
    end
  endtask

  // Sample every output just before the rising edge
  always @(negedge clk) begin
    #(HALF - 1);
    if (!rst_n) begin
      check(test_mode === 1'b0 && cut_rst_n === 1'b1 && cut_clk_en === 1'b1 && scan_en === 1'b0,
            "forced core output not at its mission value in reset");
      check(pready === 1'b0 && pd_ready === 1'b0, "pready_o or pd_ready_o not low in reset");
      if (edges > 0) begin
        check_mission("core side not at mission values in reset");
        check_known;
        check(done === 1'b0 && pass === 1'b0 && irq === 1'b0,
              "done_o, pass_o or irq_o high in reset");
      end
    end else if (released) begin
      check_known;
      check(pd_ready === 1'b0, "pd_ready_o high outside a deterministic session");
      if (quiet) begin
        check_mission("core side not at mission values after reset");
        check(done === 1'b0 && pass === 1'b0 && irq === 1'b0, "done_o, pass_o or irq_o high");
      end
      if (test_mode === 1'b1 && !in_session) begin
        in_session = 1'b1;
        session_start = after;
      end
      if (in_session && cut_req === 1'b0) begin
        in_session  = 1'b0;
        session_end = after;
      end
      if (in_session && cut_clk_en === 1'b1 && scan_en === 1'b1) begin
        shifts = shifts + 1;
        if ((^chain_si) === 1'bx) unknown_si = unknown_si + 1;
      end
      if (!in_session)
        check(chain_si === {NUM_CHAINS{1'b0}}, "chain_si_o not zero outside a session");
    end
  end

  always @(posedge clk) edges = edges + 1;

  // Acknowledge two cycles after the request, lowered one cycle after it falls
  reg req_q1 = 1'b0;

  always @(negedge clk) begin
    if (rst_n === 1'b1) begin
      req_q1  <= cut_req === 1'b1;
      cut_ack <= req_q1 && cut_req === 1'b1;
    end
  end

  // APB transfer, called just after a falling edge, returns the access-phase cycles with PREADY low
  task apb_xfer(input write, input [11:0] addr, input [31:0] wdata, output [31:0] data,
                output error, output integer waits);
    begin
      psel = 1'b1;
      penable = 1'b0;
      pwrite = write;
      paddr = addr;
      pwdata = write ? wdata : 32'h0;
      pstrb = write ? 4'hF : 4'h0;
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
      pwrite = 1'b0;
      paddr = 12'h0;
      pwdata = 32'h0;
      pstrb = 4'h0;
    end
  endtask

  // Read a register and compare it, with one wait state and no error
  task read_check(input [11:0] addr, input [31:0] expected, input [8*32-1:0] name);
    reg [31:0] data;
    reg error;
    integer waits;
    begin
      apb_xfer(1'b0, addr, 32'h0, data, error, waits);
      check(waits == 1 && error === 1'b0 && data === expected, name);
      if (!(waits == 1 && error === 1'b0 && data === expected))
        $display(
            "  %0s reads %h, %h expected, %0d wait states, PSLVERR %b",
            name,
            data,
            expected,
            waits,
            error
        );
    end
  endtask

  task write_check(input [11:0] addr, input [31:0] value, input [8*32-1:0] name);
    reg [31:0] data;
    reg error;
    integer waits;
    begin
      apb_xfer(1'b1, addr, value, data, error, waits);
      check(waits == 1 && error === 1'b0, name);
    end
  endtask

  task wait_cycles(input integer count);
    integer n;
    begin
      for (n = 0; n < count; n = n + 1) begin
        @(negedge clk);
        after = after + 1;
      end
    end
  endtask

  initial begin
    integer n;
    reg [31:0] data;
    reg error;
    integer waits;

    // Assert the reset from time 0 with every input driven
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 12'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'b001;
    start = 1'b0;
    abort = 1'b0;
    cut_ack = 1'b0;
    chain_so = {(NUM_CHAINS / 32) {32'hA5C3_0F96}};
    pd_valid = 1'b1;
    pd_data = 32'hB100_0000;
    $display("gl reset lbist: netlist of obm_lbist_top from X, %0d chains", NUM_CHAINS);

    // Forced outputs and ready pins before the first clock edge
    #1;
    check(test_mode === 1'b0 && cut_rst_n === 1'b1 && cut_clk_en === 1'b1 && scan_en === 1'b0,
          "forced core output not at its mission value at power-up");
    check(pready === 1'b0 && pd_ready === 1'b0, "pready_o or pd_ready_o not low at power-up");
    $display("power-up:");
    show_outputs;

    // Hold the reset, then release it with the ID read's setup phase in the first cycle
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) @(negedge clk);
    $display("after %0d cycles of reset:", RESET_CYCLES);
    show_outputs;
    rst_n = 1'b1;
    released = 1'b1;
    after = 1;
    apb_xfer(1'b0, REG_ID, 32'h0, data, error, waits);
    $display("ID read from the first cycle after release: %h, %0d wait states, PSLVERR %b", data,
             waits, error);
    check(waits == 1 && error === 1'b0 && data === ID_VALUE, "ID read in the first cycle");

    // Reset values of the registers
    read_check(REG_CAPS0, CAPS0_VALUE, "CAPS0");
    read_check(REG_CAPS1, CAPS1_VALUE, "CAPS1");
    read_check(REG_STATUS, 32'h0, "STATUS");
    read_check(REG_CFG, CFG_VALUE, "CFG");
    read_check(REG_SHIFT_LEN, 32'd64, "SHIFT_LEN");
    read_check(REG_PATTERNS, 32'd256, "PATTERNS");
    read_check(REG_INTERVAL, 32'd64, "INTERVAL");
    read_check(REG_TIMING, TIMING_VALUE, "TIMING");
    read_check(REG_STREAM_TIMEOUT, 32'd1024, "STREAM_TIMEOUT");
    read_check(REG_IRQ_STATUS, 32'h0, "IRQ_STATUS");
    read_check(REG_IRQ_ENABLE, 32'h0, "IRQ_ENABLE");
    read_check(REG_APPLIED, 32'h0, "APPLIED");
    read_check(REG_CYCLES, 32'h0, "CYCLES");
    read_check(REG_CHECKPOINTS, 32'h0, "CHECKPOINTS");
    read_check(REG_SESSIONS, 32'h0, "SESSIONS");
    read_check(REG_FAILS, 32'h0, "FAILS");
    read_check(REG_ABORTS, 32'h0, "ABORTS");
    read_check(REG_SEED, SEED_VALUE[31:0], "SEED word 0");
    read_check(REG_SEED + 12'h4, SEED_VALUE[63:32], "SEED word 1");
    read_check(REG_FAIL_SIG, 32'h0, "FAIL_SIG word 0");
    read_check(REG_FAIL_SIG + 12'h4, 32'h0, "FAIL_SIG word 1");
    for (n = 0; n < NUM_CHAINS / 32; n = n + 1) begin
      read_check(REG_MASK + 4 * n, 32'h0, "MASK");
    end
    for (n = 0; n < 16; n = n + 1) begin
      read_check(REG_EXP_SIG + 16 * (n / 2) + 4 * (n % 2), 32'h0, "EXP_SIG");
    end
    $display("register reset values read, %0d cycles after release", after);
    while (after < QUIET_CYCLES) wait_cycles(1);

    // Short session from the reset state: zeros from the chains match the zero signatures
    quiet = 1'b0;
    chain_so = {NUM_CHAINS{1'b0}};
    write_check(REG_SHIFT_LEN, SHIFT_LEN, "SHIFT_LEN write");
    write_check(REG_PATTERNS, PATTERNS, "PATTERNS write");
    write_check(REG_INTERVAL, 32'd1, "INTERVAL write");
    write_check(REG_IRQ_ENABLE, 32'h7F, "IRQ_ENABLE write");
    write_check(REG_CTRL, 32'h1, "CTRL.START write");
    $display("session started %0d cycles after release", after);
    n = 0;
    while (done !== 1'b1 && n < SESSION_LIMIT) begin
      wait_cycles(1);
      n = n + 1;
    end
    check(done === 1'b1, "done_o did not rise");
    $display(
        "done_o %b pass_o %b, session of %0d cycles, %0d shift cycles, %0d with chain_si_o unknown",
        done, pass, session_end - session_start, shifts, unknown_si);
    check(pass === 1'b1, "pass_o low after a session on zero chains");
    check(session_end - session_start == SESSION_CYCLES, "session length");
    check(shifts == (PATTERNS + 1) * SHIFT_LEN && unknown_si == 0, "chain_si_o unknown at a shift");
    wait_cycles(2);
    check(irq === 1'b1, "irq_o low after the session");
    read_check(REG_STATUS, 32'h0000_0106, "STATUS after the session");
    read_check(REG_APPLIED, PATTERNS, "APPLIED after the session");
    read_check(REG_CYCLES, SESSION_CYCLES, "CYCLES after the session");
    read_check(REG_CHECKPOINTS, PATTERNS, "CHECKPOINTS after the session");
    read_check(REG_IRQ_STATUS, 32'h1, "IRQ_STATUS after the session");
    check_mission("core side not at mission values after the session");
    wait_cycles(2);

    $display("checks %0d, errors %0d, %0d cycles after release", checks, errors, after);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
