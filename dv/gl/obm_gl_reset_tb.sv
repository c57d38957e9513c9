// Reset test of the netlist from an unknown state

`timescale 1ns / 1ps

module obm_gl_reset_tb;

  // Geometry of obm_synth_top with REDUCED = 1
  localparam integer N = 4;
  localparam integer MAX_W = 64;
  localparam integer AW = 14;
  localparam integer HALF = 5;
  localparam integer RUN_CYCLES = 200;

  // Hold both resets for two cycles, because m_rvalid_o is defined from the second one
  localparam integer RESET_CYCLES = 2;

  localparam [31:0] ID_VALUE = 32'h4F42_4D31;

  reg clk = 1'b0;
  reg bist_rst_n;
  reg [N-1:0] mission_rst_n;
  reg psel;
  reg penable;
  reg pwrite;
  reg [15:0] paddr;
  reg [31:0] pwdata;
  reg [3:0] pstrb;
  reg [2:0] pprot;
  wire [31:0] prdata;
  wire pready;
  wire pslverr;
  wire [7:0] irq;
  reg [N-1:0] m_req;
  reg [N-1:0] m_we;
  reg [N*AW-1:0] m_addr;
  reg [N*MAX_W-1:0] m_wdata;
  wire [N-1:0] m_ready;
  wire [N*MAX_W-1:0] m_rdata;
  wire [N-1:0] m_rvalid;

  always #(HALF) clk = ~clk;

  obm_synth_top dut (
      .clk_i         (clk),
      .bist_rst_ni   (bist_rst_n),
      .mission_rst_ni(mission_rst_n),
      .psel_i        (psel),
      .penable_i     (penable),
      .pwrite_i      (pwrite),
      .paddr_i       (paddr),
      .pwdata_i      (pwdata),
      .pstrb_i       (pstrb),
      .pprot_i       (pprot),
      .prdata_o      (prdata),
      .pready_o      (pready),
      .pslverr_o     (pslverr),
      .irq_o         (irq),
      .m_req_i       (m_req),
      .m_we_i        (m_we),
      .m_addr_i      (m_addr),
      .m_wdata_i     (m_wdata),
      .m_ready_o     (m_ready),
      .m_rdata_o     (m_rdata),
      .m_rvalid_o    (m_rvalid)
  );

  integer errors = 0;
  integer checks = 0;
  integer cycle = 0;

  task automatic check(input bit ok, input string text);
    checks = checks + 1;
    if (!ok) begin
      errors = errors + 1;
      if (errors <= 40) $display("ERROR cycle %0d: %s", cycle, text);
    end
  endtask

  // Words written and read back, one per array
  function automatic integer depth_of(input integer k);
    case (k)
      0: depth_of = 64;
      1: depth_of = 100;
      2: depth_of = 128;
      default: depth_of = 256;
    endcase
  endfunction

  function automatic integer width_of(input integer k);
    case (k)
      0: width_of = 8;
      1: width_of = 13;
      2: width_of = 64;
      default: width_of = 32;
    endcase
  endfunction

  function automatic [MAX_W-1:0] pattern(input integer k);
    reg [MAX_W-1:0] value;
    reg [MAX_W-1:0] keep;
    value = 64'h5A3C_96E1_C3A5_0F69 + 64'h1111_1111_1111_1111 * k;
    keep = width_of(k) == MAX_W ? {MAX_W{1'b1}} : (64'd1 << width_of(k)) - 64'd1;
    pattern = value & keep;
  endfunction

  // Mission master stage of each array (0 write, 1 read, 2 read data, 3 done)
  integer stage[N];

  // Check that every control output is known
  task automatic check_known(input string where);
    check(!$isunknown(m_ready), $sformatf("%s: m_ready_o %b", where, m_ready));
    check(!$isunknown(m_rvalid), $sformatf("%s: m_rvalid_o %b", where, m_rvalid));
    check(!$isunknown(pready), $sformatf("%s: pready_o %b", where, pready));
    check(!$isunknown(pslverr), $sformatf("%s: pslverr_o %b", where, pslverr));
    check(!$isunknown(irq), $sformatf("%s: irq_o %b", where, irq));
  endtask

  initial begin
    integer k;
    integer after;
    reg [MAX_W-1:0] data;
    reg [MAX_W-1:0] written;
    reg rvalid_expected;

    // Assert both resets from time 0 with the inputs idle
    bist_rst_n = 1'b0;
    mission_rst_n = {N{1'b0}};
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = 16'h0;
    pwdata = 32'h0;
    pstrb = 4'h0;
    pprot = 3'b001;
    m_req = {N{1'b0}};
    m_we = {N{1'b0}};
    m_addr = {N * AW{1'b0}};
    m_wdata = {N * MAX_W{1'b0}};
    for (k = 0; k < N; k = k + 1) stage[k] = 0;
    $display("gl reset: netlist of obm_synth_top from X, both resets held %0d cycles",
             RESET_CYCLES);

    // Check the outputs in each reset cycle
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      #(HALF - 1);
      check(pready === 1'b0, $sformatf("pready_o %b in bist reset", pready));
      check(pslverr === 1'b0, $sformatf("pslverr_o %b in bist reset", pslverr));
      check(m_ready === {N{1'b0}}, $sformatf("m_ready_o %b in mission reset", m_ready));
      if (cycle > 0)
        check(m_rvalid === {N{1'b0}}, $sformatf("m_rvalid_o %b in mission reset", m_rvalid));
      $display("reset cycle %0d: m_ready_o %b m_rvalid_o %b pready_o %b pslverr_o %b irq_o %b",
               cycle, m_ready, m_rvalid, pready, pslverr, irq);
      @(negedge clk);
    end

    // Release, then start a mission write on every array and an ID read in the first cycle
    bist_rst_n = 1'b1;
    mission_rst_n = {N{1'b1}};
    for (after = 1; after <= RUN_CYCLES; after = after + 1) begin
      for (k = 0; k < N; k = k + 1) begin
        m_req[k] = 1'b0;
        m_we[k]  = 1'b0;
        if (stage[k] <= 1) begin
          m_req[k] = 1'b1;
          m_we[k] = stage[k] == 0;
          m_addr[k*AW+:AW] = depth_of(k) - 1;
          m_wdata[k*MAX_W+:MAX_W] = stage[k] == 0 ? pattern(k) : {MAX_W{1'b0}};
        end
      end
      psel = after >= 1 && after <= 3;
      penable = after >= 2 && after <= 3;
      paddr = 16'h0000;

      #(HALF - 1);
      cycle = RESET_CYCLES + after - 1;
      check_known($sformatf("cycle %0d after release", after));
      if (after == 1) begin
        $display(
            "first cycle after release: m_ready_o %b m_rvalid_o %b pready_o %b pslverr_o %b irq_o %b",
            m_ready, m_rvalid, pready, pslverr, irq);
        check(m_ready === {N{1'b0}}, $sformatf(
              "m_ready_o %b in the first cycle after release", m_ready));
      end
      check(irq === 8'h00, $sformatf("irq_o %b", irq));

      // Check the ID read and its one wait state
      if (after == 2) check(pready === 1'b0, "pready_o high in the first access-phase cycle");
      if (after == 3) begin
        check(pready === 1'b1 && pslverr === 1'b0 && prdata === ID_VALUE, $sformatf(
              "ID read: pready_o %b pslverr_o %b prdata_o %h", pready, pslverr, prdata));
        $display("APB ID read in cycles 1 to 3 after release: %h", prdata);
      end

      // Step the write, read and read data of each array
      for (k = 0; k < N; k = k + 1) begin
        data = m_rdata[k*MAX_W+:MAX_W];
        rvalid_expected = stage[k] == 2;
        check(m_rvalid[k] === rvalid_expected, $sformatf(
              "array %0d m_rvalid_o %b, %b expected", k, m_rvalid[k], rvalid_expected));
        case (stage[k])
          0:
          if (m_ready[k] === 1'b1) begin
            check(after == 2, $sformatf(
                  "array %0d write accepted %0d cycles after release", k, after));
            stage[k] = 1;
          end
          1: begin
            check(m_ready[k] === 1'b1, $sformatf(
                  "array %0d read refused %0d cycles after release", k, after));
            if (m_ready[k] === 1'b1) stage[k] = 2;
          end
          2: begin
            written = pattern(k);
            check(m_rvalid[k] === 1'b1 && data === written, $sformatf(
                  "array %0d read back rvalid %b data %h, %h written", k, m_rvalid[k], data, written
                  ));
            $display(
                "array %0d: word %0d written from cycle 1 after release, read back %h in cycle %0d",
                k, depth_of(k) - 1, data, after);
            stage[k] = 3;
          end
          default: ;
        endcase
      end
      @(negedge clk);
    end

    for (k = 0; k < N; k = k + 1)
    check(stage[k] == 3, $sformatf("array %0d write and read never completed", k));
    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
