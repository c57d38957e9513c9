// Gate-level test of the reduced build

`timescale 1ns / 1ps

`include "obm_apb_host.svh"

module obm_gl_tb;
  import obm_pkg::*;
  import obm_tb_pkg::*;

  // Geometry of obm_synth_top with REDUCED = 1
  localparam int N = 4;
  localparam int MAX_W = 64;
  localparam int AW = OBM_ADDR_W;
  localparam int DEPTH[N] = '{64, 100, 128, 256};
  localparam int WIDTH[N] = '{8, 13, 64, 32};
  localparam int DOMAIN[N] = '{0, 1, 2, 3};
  localparam bit MACRO[N] = '{1'b0, 1'b0, 1'b1, 1'b1};

  localparam int HALF = 5;
  localparam int RESET_CYCLES = 2;
  localparam int READ_LOAD_PM = 250;
  localparam int RUN_LIMIT = 60_000;

  // Clock and resets
  logic clk = 1'b0;
  logic bist_rst_n;
  logic [N-1:0] mission_rst_n;
  int cycle = 0;

  always #(HALF) clk = ~clk;

  // Ports
  obm_apb_if apb (.clk(clk));
  obm_apb_host host;
  logic [7:0] irq;
  logic [N-1:0] m_req;
  logic [N-1:0] m_we;
  logic [N*AW-1:0] m_addr;
  logic [N*MAX_W-1:0] m_wdata;
  logic [N-1:0] m_ready;
  logic [N*MAX_W-1:0] m_rdata;
  logic [N-1:0] m_rvalid;

  // Select the reduced build when the RTL stands in for the netlist
`ifdef OBM_GL_RTL
  defparam dut.REDUCED = 1'b1;
`endif

  obm_synth_top dut (
      .clk_i         (clk),
      .bist_rst_ni   (bist_rst_n),
      .mission_rst_ni(mission_rst_n),
      .psel_i        (apb.psel),
      .penable_i     (apb.penable),
      .pwrite_i      (apb.pwrite),
      .paddr_i       (apb.paddr),
      .pwdata_i      (apb.pwdata),
      .pstrb_i       (apb.pstrb),
      .pprot_i       (apb.pprot),
      .prdata_o      (apb.prdata),
      .pready_o      (apb.pready),
      .pslverr_o     (apb.pslverr),
      .irq_o         (irq),
      .m_req_i       (m_req),
      .m_we_i        (m_we),
      .m_addr_i      (m_addr),
      .m_wdata_i     (m_wdata),
      .m_ready_o     (m_ready),
      .m_rdata_o     (m_rdata),
      .m_rvalid_o    (m_rvalid)
  );

  // Scoreboard state
  word_t shadow[N][];
  word_t mask[N];
  access_t directed[N][$];
  bit req[N];
  bit req_directed[N];
  access_t cur[N];
  int waits[N];
  bit traffic;
  bit checking;
  bit rd_pending[N];
  word_t rd_expect[N];
  int rd_addr[N];
  bit rst_prev[N];
  longint mission_reads[N];
  longint mission_writes[N];
  longint directed_done[N];
  int errors = 0;
  int checks = 0;
  string phase = "reset";

  function automatic void fail(string text);
    errors++;
    if (errors <= 40) $display("[%0t] ERROR (%s): %s", $time, phase, text);
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) fail(text);
  endfunction

  function automatic word_t random_word(int k);
    word_t w;
    for (int b = 0; b < TB_MAX_W; b += 32) w[b+:32] = $urandom;
    return w & mask[k];
  endfunction

  // Drive the mission requests after the falling edge
  task automatic drive();
    for (int k = 0; k < N; k++) begin
      bit roll = $urandom_range(999, 0) < READ_LOAD_PM;
      if (!req[k] && directed[k].size() > 0) begin
        cur[k] = directed[k].pop_front();
        req[k] = 1'b1;
        req_directed[k] = 1'b1;
        waits[k] = 0;
      end else if (!req[k] && traffic && mission_rst_n[k] && roll) begin
        cur[k].we = 1'b0;
        cur[k].addr = $urandom_range(DEPTH[k] - 1, 0);
        cur[k].data = random_word(k);
        req[k] = 1'b1;
        req_directed[k] = 1'b0;
        waits[k] = 0;
      end
      m_req[k] = req[k];
      m_we[k] = req[k] ? cur[k].we : 1'b0;
      m_addr[k*AW+:AW] = AW'(req[k] ? cur[k].addr : 0);
      m_wdata[k*MAX_W+:MAX_W] = MAX_W'(req[k] ? cur[k].data : '0);
    end
  endtask

  // Sample just before the rising edge, once every output has settled
  task automatic sample_outputs();
    cycle++;
    for (int k = 0; k < N; k++) begin
      logic ready = m_ready[k];
      logic rvalid = m_rvalid[k];
      logic [MAX_W-1:0] rdata = m_rdata[k*MAX_W+:MAX_W];
      bit accepted;

      if (!checking) begin
        rd_pending[k] = 1'b0;
        rst_prev[k]   = mission_rst_n[k];
        continue;
      end
      if ($isunknown({ready, rvalid}))
        fail($sformatf("array %0d ready %b rvalid %b", k, ready, rvalid));

      // Check the data of the previous cycle's read
      if (rd_pending[k]) begin
        check(rvalid === 1'b1, $sformatf("array %0d no read data for word %0d", k, rd_addr[k]));
        check(word_t'(rdata) === rd_expect[k], $sformatf(
              "array %0d word %0d reads %h, true value %h", k, rd_addr[k], rdata, rd_expect[k]));
      end else if (rvalid === 1'b1) fail($sformatf("array %0d read data without a read", k));
      rd_pending[k] = 1'b0;

      // Check ready in and after a mission reset
      if (!mission_rst_n[k] && ready !== 1'b0)
        fail($sformatf("array %0d ready in mission reset", k));
      if (mission_rst_n[k] && !rst_prev[k] && ready !== 1'b0)
        fail($sformatf("array %0d ready in the first cycle after mission reset", k));

      // Record the accepted access
      accepted = req[k] && ready === 1'b1;
      if (accepted) begin
        if (cur[k].we) begin
          shadow[k][cur[k].addr] = cur[k].data & mask[k];
          mission_writes[k]++;
        end else begin
          rd_pending[k] = 1'b1;
          rd_expect[k] = shadow[k][cur[k].addr];
          rd_addr[k] = cur[k].addr;
          mission_reads[k]++;
        end
        if (req_directed[k]) directed_done[k]++;
        req[k] = 1'b0;
      end else if (req[k] && mission_rst_n[k] && rst_prev[k]) begin
        waits[k]++;
        if (waits[k] > 1) fail($sformatf("array %0d access waited %0d cycles", k, waits[k]));
      end
      rst_prev[k] = mission_rst_n[k];
    end
  endtask

  always begin
    @(negedge clk);
    drive();
    #(HALF - 1);
    sample_outputs();
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Registers
  function automatic logic [15:0] domain_reg(int d, logic [11:0] offset);
    return 16'(16'h1000 * (d + 1)) | 16'(offset);
  endfunction

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    host.read(addr, data);
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    host.write(addr, data);
  endtask

  // Wait until no array of the mask is in flight, or also due, seen twice in a row
  task automatic wait_idle(logic [31:0] array_mask, int limit, bit with_due);
    logic [31:0] inflight;
    logic [31:0] due = '0;
    int quiet = 0;
    int start = cycle;
    while (quiet < 2) begin
      reg_read(16'(REG_ARRAY_INFLIGHT), inflight);
      if (with_due) reg_read(16'(REG_ARRAY_DUE), due);
      quiet = ((inflight | due) & array_mask) == 0 ? quiet + 1 : 0;
      if (cycle - start > limit) begin
        fail($sformatf("arrays %h still in flight after %0d cycles", inflight & array_mask, limit));
        return;
      end
      wait_cycles(16);
    end
  endtask

  // Wait until every directed access of every array is accepted
  task automatic wait_directed();
    bit busy = 1'b1;
    while (busy) begin
      wait_cycles(1);
      busy = 1'b0;
      for (int k = 0; k < N; k++) begin
        if (directed[k].size() > 0 || (req[k] && req_directed[k])) busy = 1'b1;
      end
    end
    wait_cycles(2);
  endtask

  // Expected ARRAY_STATUS of one array
  typedef struct {
    int state;
    int outcome;
    int cause;
    int fail_mask;
    int first_pair;
    int starved;
    int consec;
  } status_t;

  task automatic check_status(int k, status_t expected);
    logic [31:0] v;
    logic [31:0] want;
    reg_read(16'(REG_ARRAY_STATUS) + 16'(4 * k), v);
    want = {
      1'b0,
      3'(DOMAIN[k]),
      8'(expected.consec),
      1'(expected.starved),
      3'(expected.first_pair),
      8'(expected.fail_mask),
      1'b0,
      3'(expected.cause),
      2'(expected.outcome),
      2'(expected.state)
    };
    $display("  array %0d ARRAY_STATUS %08h, state %0d outcome %0d cause %0d mask %02h", k, v,
             v[1:0], v[3:2], v[6:4], v[15:8]);
    check(v == want, $sformatf("array %0d ARRAY_STATUS %08h, expected %08h", k, v, want));
  endtask

  task automatic check_counts(int d, int runs, int aborts, int fails);
    logic [31:0] r;
    logic [31:0] a;
    logic [31:0] f;
    reg_read(domain_reg(d, REG_RUN_COUNT), r);
    reg_read(domain_reg(d, REG_ABORT_COUNT), a);
    reg_read(domain_reg(d, REG_FAIL_COUNT), f);
    if (d < N) $display("  domain %0d RUN_COUNT %0d ABORT_COUNT %0d FAIL_COUNT %0d", d, r, a, f);
    check({r, a, f} == {32'(runs), 32'(aborts), 32'(fails)}, $sformatf(
          "domain %0d counts %0d %0d %0d, expected %0d %0d %0d", d, r, a, f, runs, aborts, fails));
  endtask

  // Count test accesses at the macro of an array, all accesses less the mission ones
  int macro_key[N];
  longint reads_base[N];
  longint writes_base[N];

  function automatic void macro_mark(int k);
    if (!MACRO[k]) return;
    reads_base[k]  = obm_gl_pkg::macro_reads[macro_key[k]] - mission_reads[k];
    writes_base[k] = obm_gl_pkg::macro_writes[macro_key[k]] - mission_writes[k];
  endfunction

  function automatic longint test_reads(int k);
    return obm_gl_pkg::macro_reads[macro_key[k]] - mission_reads[k] - reads_base[k];
  endfunction

  function automatic longint test_writes(int k);
    return obm_gl_pkg::macro_writes[macro_key[k]] - mission_writes[k] - writes_base[k];
  endfunction

  // Load the reference model with the true contents
  function automatic ram_state model_ram(int k);
    ram_state ram = new(k, DEPTH[k], WIDTH[k]);
    foreach (shadow[k][a]) ram.mem[a] = shadow[k][a];
    return ram;
  endfunction

  // Program the global and domain registers for runs started by ARRAY_DUE only
  task automatic setup();
    logic [31:0] v;
    reg_read(16'(REG_ID), v);
    check(v == OBM_ID_VALUE, $sformatf("ID reads %08h", v));
    reg_read(16'(REG_CAPS), v);
    check(v[7:0] == 8'(N), $sformatf("CAPS reads %08h, %0d arrays expected", v, N));
    for (int d = 0; d < N; d++) begin
      reg_write(domain_reg(d, REG_PERIOD), 32'hffff_ffff);
      reg_write(domain_reg(d, REG_DCTRL), 32'h0008_0101);
    end
    reg_write(16'(REG_CTRL), 32'h0000_0401);
  endtask

  // Fill every word, so the true contents are known
  task automatic fill();
    phase = "fill";
    $display("[%0t] fill: mission writes to every word", $time);
    for (int k = 0; k < N; k++) begin
      for (int a = 0; a < DEPTH[k]; a++) directed[k].push_back('{1'b1, a, random_word(k)});
    end
    wait_directed();
  endtask

  // Base run on every array with mission reads throughout
  task automatic base_run();
    run_result expected[N];
    status_t   s;
    phase = "base run";
    for (int k = 0; k < N; k++) begin
      ram_state ram = model_ram(k);
      expected[k] = trsmarch_model::run(ram, 1'b0);
      macro_mark(k);
    end
    $display("[%0t] base run: every array, mission reads at %0d per mille", $time, READ_LOAD_PM);
    traffic = 1'b1;
    reg_write(16'(REG_ARRAY_DUE), 32'hf);
    wait_idle(32'hf, RUN_LIMIT, 1'b1);
    for (int k = 0; k < N; k++) begin
      s = '{0, 1, 0, 0, 0, 0, 0};
      if (expected[k].fail_mask != 0) s.outcome = 2;
      s.fail_mask  = int'(expected[k].fail_mask);
      s.first_pair = expected[k].first_pair;
      check_status(k, s);
      if (MACRO[k]) begin
        longint reads = test_reads(k);
        longint writes = test_writes(k);
        $display("  array %0d test reads %0d writes %0d at the macro, model %0d and %0d", k, reads,
                 writes, expected[k].reads, expected[k].writes);
        check(reads == expected[k].reads && writes == expected[k].writes, $sformatf(
              "array %0d test reads %0d writes %0d, model %0d and %0d",
              k,
              reads,
              writes,
              expected[k].reads,
              expected[k].writes
              ));
      end
    end
    for (int d = 0; d < 8; d++) begin
      bit used = 1'b0;
      int fails = 0;
      for (int k = 0; k < N; k++) begin
        if (DOMAIN[k] != d) continue;
        used = 1'b1;
        fails += expected[k].fail_mask != 0;
      end
      check_counts(d, used, 0, fails);
    end
  endtask

  // Abort each run with a mission write, then disable the array so it does not run again
  logic [31:0] array_en;
  int abort_op[N];

  task automatic abort_one(int k, int start);
    logic [31:0] v;
    access_t acc;
    int trigger = 6 * DEPTH[k];
    int middle = DEPTH[k] + DEPTH[k] / 2;
    string note = "";
    int aborted_at;

    // Wait for the middle of M2 scan2 at a macro. A flop array has no pins to watch, so it
    // waits 6n cycles, which lands in M2 scan1 at this read load.
    if (MACRO[k]) begin
      longint writes = test_writes(k);
      while (writes < middle) begin
        wait_cycles(1);
        writes = test_writes(k);
        if (cycle - start > RUN_LIMIT) begin
          fail($sformatf("array %0d run never reached its abort point", k));
          return;
        end
      end
    end else wait_cycles(trigger - (cycle - start));
    reg_read(16'(REG_ARRAY_STATUS) + 16'(4 * k), v);
    check(v[1:0] == 2'd1, $sformatf("array %0d not running at its abort point (%08h)", k, v));

    // Abort with a mission write, then clear the enable
    acc = '{1'b1, $urandom_range(DEPTH[k] - 1, 0), random_word(k)};
    begin
      longint done = directed_done[k];
      directed[k].push_back(acc);
      while (directed_done[k] == done) wait_cycles(1);
    end
    abort_op[k] = MACRO[k] ? int'(test_reads(k) + test_writes(k)) : -1;
    if (MACRO[k]) note = $sformatf(", %0d test operations done", abort_op[k]);
    $display("[%0t] abort: array %0d mission write to word %0d, cycle %0d of the run%s", $time, k,
             acc.addr, cycle - start, note);
    aborted_at = cycle;
    array_en &= ~(32'(1) << k);
    reg_write(16'(REG_ARRAY_EN), array_en);

    // Time the restore up to the terminal event, which a clean map would send at once
    do begin
      reg_read(16'(REG_ARRAY_STATUS) + 16'(4 * k), v);
      if (cycle - aborted_at > RUN_LIMIT) return;
    end while (v[1:0] != 2'd0);
    $display("[%0t] abort: array %0d idle %0d cycles after its aborting write", $time, k,
             cycle - aborted_at);
  endtask

  task automatic abort_run();
    int start;
    status_t s;
    logic [31:0] v;
    phase = "abort";
    $display("[%0t] abort: runs on every array, each ended by a mission write", $time);
    for (int k = 0; k < N; k++) macro_mark(k);
    array_en = 32'hf;
    reg_write(16'(REG_ARRAY_DUE), 32'hf);
    start = cycle;
    fork
      abort_one(0, start);
      abort_one(1, start);
      abort_one(2, start);
      abort_one(3, start);
    join
    wait_idle(32'hf, RUN_LIMIT, 1'b0);
    for (int k = 0; k < N; k++) begin
      check_status(k, '{0, 3, 1, 0, 0, 0, 1});
      if (MACRO[k]) check_restore(k);
    end
    for (int d = 0; d < 8; d++) check_counts(d, d < N, d < N, 0);

    // Expect the arrays due again, with nothing logged and no interrupt status
    reg_read(16'(REG_ARRAY_DUE), v);
    check(v == 32'hf, $sformatf("ARRAY_DUE reads %08h after the aborts, 0000000f expected", v));
    reg_read(16'(REG_LOG_STATUS), v);
    check(v == 0, $sformatf("LOG_STATUS reads %08h after the aborts", v));
    for (int d = 0; d < N; d++) begin
      reg_read(domain_reg(d, REG_IRQ_STATUS), v);
      check(v == 0, $sformatf("domain %0d IRQ_STATUS reads %08h after the aborts", d, v));
    end
  endtask

  // Count the writes of a run cut after op_limit operations and of its restore
  function automatic int model_writes(int k, int op_limit);
    trsmarch_model model = new(DEPTH[k], WIDTH[k], 1'b0);
    polarity_map map = model.map_after(op_limit);
    test_op_t restore[$];
    int writes = 0;
    for (int i = 0; i < op_limit; i++) writes += model.ops[i].we;
    model.restore_list(map, restore);
    foreach (restore[i]) writes += restore[i].we;
    return writes;
  endfunction

  // Compare the macro writes with the model. The sequencer may grant up to two more run
  // operations after the aborting write.
  function automatic void check_restore(int k);
    longint writes = test_writes(k);
    bit match = 1'b0;
    string options = "";
    for (int extra = 0; extra <= 2; extra++) begin
      int expected = model_writes(k, abort_op[k] + extra);
      options = {options, $sformatf(" %0d", expected)};
      if (writes == expected) match = 1'b1;
    end
    $display("  array %0d run and restore wrote %0d words at the macro, model%s", k, writes,
             options);
    check(match, $sformatf(
          "array %0d run and restore wrote %0d words, model gives%s", k, writes, options));
  endfunction

  // Read every word through the map, then again after a mission reset clears the map
  task automatic check_contents();
    phase   = "contents";
    traffic = 1'b0;
    wait_cycles(4);
    $display("[%0t] contents: mission reads of every word", $time);
    for (int k = 0; k < N; k++)
      for (int a = 0; a < DEPTH[k]; a++) directed[k].push_back('{1'b0, a, '0});
    wait_directed();
    $display("[%0t] contents: mission reset, then raw reads of every word", $time);
    mission_rst_n = '0;
    wait_cycles(RESET_CYCLES);
    mission_rst_n = '1;
    for (int k = 0; k < N; k++)
      for (int a = 0; a < DEPTH[k]; a++) directed[k].push_back('{1'b0, a, '0});
    wait_directed();
  endtask

  initial begin
    int watchdog;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 200_000;
    host = new(apb, HALF, "apb");
    host.idle();
    bist_rst_n = 1'b0;
    mission_rst_n = '0;
    traffic = 1'b0;
    checking = 1'b0;
    m_req = '0;
    m_we = '0;
    m_addr = '0;
    m_wdata = '0;
    for (int k = 0; k < N; k++) begin
      mask[k] = '0;
      for (int b = 0; b < WIDTH[k]; b++) mask[k][b] = 1'b1;
      shadow[k] = new[DEPTH[k]];
      req[k] = 1'b0;
      req_directed[k] = 1'b0;
      rd_pending[k] = 1'b0;
      rst_prev[k] = 1'b0;
      mission_reads[k] = 0;
      mission_writes[k] = 0;
      directed_done[k] = 0;
      reads_base[k] = 0;
      writes_base[k] = 0;
    end
`ifdef OBM_GL_RTL
    $display("gl test: RTL of obm_synth_top, REDUCED = 1");
`else
    $display("gl test: netlist of obm_synth_top");
`endif
    fork
      begin
        wait_cycles(watchdog);
        $display("TEST FAILED: watchdog after %0d cycles in %s", watchdog, phase);
        $finish;
      end
    join_none

    // Reset both sides, then wait out the settle window
    wait_cycles(RESET_CYCLES);
    checking = 1'b1;
    bist_rst_n = 1'b1;
    mission_rst_n = '1;
    host.align();
    wait_cycles(2 * N + 4 + 16 + 4);

    // Find the one macro of each macro array
    for (int k = 0; k < N; k++) begin
      int instances = 0;
      if (!MACRO[k]) continue;
      macro_key[k] = obm_gl_pkg::macro_key(DEPTH[k], WIDTH[k]);
      if (obm_gl_pkg::macro_instances.exists(macro_key[k]))
        instances = obm_gl_pkg::macro_instances[macro_key[k]];
      if (instances != 1) begin
        $display("TEST FAILED: no single fakeram7_%0dx%0d macro for array %0d", DEPTH[k], WIDTH[k],
                 k);
        $finish;
      end
    end

    phase = "setup";
    setup();
    fill();
    base_run();
    abort_run();
    check_contents();

    phase = "end";
    check(irq === 8'h00, $sformatf("irq_o %b", irq));
    for (int k = 0; k < N; k++) begin
      if (MACRO[k])
        check(obm_gl_pkg::macro_unknown[macro_key[k]] == 0, $sformatf(
              "array %0d macro enable unknown in %0d cycles",
              k,
              obm_gl_pkg::macro_unknown[macro_key[k]]
              ));
      $display("array %0d: %0d mission reads and %0d writes checked", k, mission_reads[k],
               mission_writes[k]);
    end
    errors += int'(host.errors);
    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
