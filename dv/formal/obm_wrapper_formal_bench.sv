// Random traffic into the wrapper proof harness

module obm_wrapper_formal_bench
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit CHECK_FETCH = 1'b0,
    parameter int unsigned SEED = 1,
    parameter int unsigned ROUNDS = 12,
    parameter string NAME = "bench",
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned BW = $clog2(DEPTH + 1)
) (
    input  bit clk,
    output bit done,
    output bit failed
);

  localparam int unsigned FREE_CYCLES = 2000;
  localparam int unsigned SCAN_CYCLES = 300;
  localparam int unsigned RESTORE_CYCLES = 200;
  localparam int unsigned RESTORE_BOUND = 3 * DEPTH;

  typedef enum int {
    T_FREE,
    T_SCAN,
    T_RESTORE
  } test_mode_e;

  typedef enum int {
    S_FETCH,
    S_GAP,
    S_WRITE_BACK
  } scan_step_e;

  logic                               mission_rst_ni = 1'b0;
  logic                               m_req = 1'b0;
  logic                               m_we = 1'b0;
  logic        [              AW-1:0] m_addr = '0;
  logic        [           WIDTH-1:0] m_wdata = '0;
  logic                               m_ready;
  logic        [           WIDTH-1:0] m_rdata;
  logic                               m_rvalid;
  logic                               test_valid = 1'b0;
  logic                               test_write = 1'b0;
  logic        [              AW-1:0] test_addr = '0;
  logic                               test_down = 1'b0;
  obm_tag_t                           test_tag = '0;
  logic                               reorg = 1'b0;
  logic                               drop = 1'b0;
  logic                               force_en = 1'b0;
  logic        [OBM_FORCE_WAIT_W-1:0] force_wait = '0;
  logic                               restore = 1'b0;

  test_mode_e                         mode = T_FREE;
  scan_step_e                         scan = S_FETCH;
  logic                               scan_down = 1'b0;
  logic        [              AW-1:0] scan_addr = '0;
  int unsigned                        busy_pct = 50;
  int unsigned                        write_pct = 30;
  int unsigned                        reset_left = 0;
  logic                               rst_past = 1'b0;
  logic                               dirty_past = 1'b0;
  logic                               granted_past = 1'b0;

  int unsigned                        n_reads = 0;
  int unsigned                        n_reads_complemented = 0;
  int unsigned                        n_mission_writes = 0;
  int unsigned                        n_write_backs = 0;
  int unsigned                        n_refused = 0;
  int unsigned                        n_edge_writes = 0;
  int unsigned                        n_forced = 0;
  int unsigned                        n_resets = 0;
  int unsigned                        n_first_requests = 0;
  int unsigned                        n_restores = 0;
  int unsigned                        longest_restore = 0;
  int unsigned                        max_dirty_words = 0;

  obm_wrapper_formal #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .RESTORE_BOUND(RESTORE_BOUND),
      .CHECK_FETCH(CHECK_FETCH)
  ) u_harness (
      .clk_i(clk),
      .mission_rst_ni(mission_rst_ni),
      .m_req_i(m_req),
      .m_we_i(m_we),
      .m_addr_i(m_addr),
      .m_wdata_i(m_wdata),
      .m_ready_o(m_ready),
      .m_rdata_o(m_rdata),
      .m_rvalid_o(m_rvalid),
      .test_valid_i(test_valid),
      .test_write_i(test_write),
      .test_addr_i(test_addr),
      .test_down_i(test_down),
      .test_tag_i(test_tag),
      .reorg_i(reorg),
      .drop_i(drop),
      .force_en_i(force_en),
      .force_wait_i(force_wait),
      .restore_i(restore)
  );

  obm_tb_pkg::obm_tb_prng rng = new(SEED);

  // Legal step addresses of the current map
  function automatic logic [AW-1:0] step_addr(logic down);
    logic [BW-1:0] b = u_harness.b;
    logic uniform = (b == '0) || (b == BW'(DEPTH));
    if (down) return uniform ? AW'(DEPTH - 1) : AW'(b - BW'(1));
    return uniform ? '0 : AW'(b);
  endfunction

  // Drive the mission port and its reset
  task automatic drive_mission();
    if (reset_left == 0 && rng.below(3000) == 0) begin
      reset_left = 1 + rng.below(3);
      n_resets++;
    end
    mission_rst_ni = (reset_left == 0);
    if (reset_left != 0) reset_left--;
    m_req = rng.chance(busy_pct);
    m_we = rng.chance(write_pct);
    m_addr = AW'(rng.below(DEPTH));
    m_wdata = WIDTH'(rng.below(1 << WIDTH));

    // Aim some writes at the edge during reorganization
    if (m_we && u_harness.map.reorg && u_harness.map.dirty && rng.chance(30)) begin
      m_addr = u_harness.map.edge_addr;
    end
  endtask

  // Any operation on the test side, legal or not
  task automatic drive_free();
    restore = 1'b0;
    test_valid = rng.chance(70);
    test_write = rng.chance(40);
    test_addr = AW'(rng.below(DEPTH));
    test_down = rng.chance(50);
    test_tag = obm_tag_t'(rng.below(1 << $bits(obm_tag_t)));
    reorg = rng.chance(50);
    drop = rng.chance(5);

    // Aim some operations at a legal step
    if (rng.chance(40)) begin
      test_addr = step_addr(test_down);
    end
  endtask

  // Scan2-like fetch and write-back steps, with some illegal ones mixed in
  task automatic drive_scan();
    restore = 1'b0;
    reorg = rng.chance(10);
    drop = rng.chance(1);
    test_tag = '0;
    unique case (scan)
      S_FETCH: begin
        test_valid = 1'b1;
        test_write = 1'b0;
        test_tag.fetch = 1'b1;
        test_addr = step_addr(scan_down);
        test_down = scan_down;
      end
      S_GAP: begin
        test_valid = rng.chance(30);
        test_write = 1'b0;
        test_addr  = AW'(rng.below(DEPTH));
      end
      default: begin
        test_valid = 1'b1;
        test_write = 1'b1;
        test_addr  = scan_addr;
        test_down  = scan_down;
      end
    endcase
    if (rng.chance(4)) begin
      test_valid = 1'b1;
      test_write = 1'b1;
      test_addr  = AW'(rng.below(DEPTH));
      test_down  = rng.chance(50);
    end
  endtask

  // Advance the scan after the clock edge
  task automatic follow_scan(logic granted, logic live);
    unique case (scan)
      S_FETCH: begin
        if (granted && !test_write) begin
          scan = S_GAP;
          scan_addr = test_addr;
        end
      end
      S_GAP: begin
        scan = S_WRITE_BACK;
      end
      default: begin
        if (granted && test_write && test_addr == scan_addr) begin
          scan = S_FETCH;
          if (rng.chance(8)) scan_down = ~scan_down;
        end else if (!live) begin
          scan = S_FETCH;
        end
      end
    endcase
  endtask

  // Count what the traffic reached
  always @(posedge clk) begin
    rst_past <= mission_rst_ni;
    dirty_past <= u_harness.map.dirty;
    granted_past <= u_harness.test.grant;
    if (u_harness.started_q) begin
      if (m_rvalid) n_reads++;
      if (m_rvalid && u_harness.u_wrapper.m_rpol_q) n_reads_complemented++;
      if (u_harness.m_write) n_mission_writes++;
      if (u_harness.test_ram_write) n_write_backs++;
      if (u_harness.map.wb_refused) n_refused++;
      if (u_harness.u_wrapper.edge_write) n_edge_writes++;
      if (mission_rst_ni && rst_past && !m_ready) n_forced++;
      if (mission_rst_ni && !rst_past && m_req) n_first_requests++;
      if (restore && mission_rst_ni && dirty_past && !u_harness.map.dirty) n_restores++;
      if (int'(u_harness.idle_q) > longest_restore) longest_restore = int'(u_harness.idle_q);
      if (int'(u_harness.dirty_words) > max_dirty_words)
        max_dirty_words = int'(u_harness.dirty_words);
    end
  end

  // Run one phase of traffic
  task automatic run_phase(test_mode_e phase_mode, int unsigned cycles, int unsigned busy,
                           int unsigned writes);
    mode = phase_mode;
    busy_pct = busy;
    write_pct = writes;
    scan = S_FETCH;
    force_en = rng.chance(70);
    force_wait = OBM_FORCE_WAIT_W'(rng.below(6));
    for (int unsigned c = 0; c < cycles; c++) begin
      @(negedge clk);
      if (mode == T_SCAN && c != 0) follow_scan(granted_past, u_harness.map.fetch_live);
      drive_mission();
      unique case (mode)
        T_FREE: drive_free();
        T_SCAN: drive_scan();
        default: begin
          restore = 1'b1;
          test_valid = 1'b0;

          // Leave the port idle at first so that a long restore can run to its end
          if (c < RESTORE_BOUND + 8 || (c / 32) % 2 == 1) m_req = 1'b0;
        end
      endcase
    end
  endtask

  initial begin
    u_harness.u_wrapper.u_wrapper_chk.allow_illegal_wb = 1'b1;
    $display("[%s] start: DEPTH %0d, WIDTH %0d, FORCED_SLOT_EN %0d", NAME, DEPTH, WIDTH,
             FORCED_SLOT_EN);

    // Hold mission reset for a few cycles
    repeat (3) @(negedge clk);
    mission_rst_ni = 1'b1;

    for (int unsigned round = 0; round < ROUNDS; round++) begin
      run_phase(T_FREE, FREE_CYCLES, 20 + rng.below(60), 10 + rng.below(50));
      for (int unsigned pass = 0; pass < 6; pass++) begin
        run_phase(T_SCAN, 20 + rng.below(SCAN_CYCLES), rng.below(50), rng.below(30));
        run_phase(T_RESTORE, RESTORE_CYCLES, 20 + rng.below(40), 20 + rng.below(60));
      end
      $display(
          "[%s] round %0d: %0d reads (%0d complemented), %0d writes, %0d write-backs, %0d refused, %0d edge writes",
          NAME, round, n_reads, n_reads_complemented, n_mission_writes, n_write_backs, n_refused,
          n_edge_writes);
      $display(
          "[%s] round %0d: %0d restores, longest idle restore %0d cycles (bound %0d), %0d resets (%0d requests right after), %0d forced slots",
          NAME, round, n_restores, longest_restore, RESTORE_BOUND, n_resets, n_first_requests,
          n_forced);
    end

    // Require that every kind of event was reached
    if (n_reads_complemented == 0) fail("no read of a complemented word");
    if (n_write_backs == 0) fail("no write-back landed");
    if (n_refused == 0) fail("no write-back refused");
    if (n_edge_writes == 0) fail("no edge write");
    if (n_restores == 0) fail("no restore finished");
    if (n_resets == 0) fail("no mission reset in traffic");
    if (n_first_requests == 0) fail("no request in the first cycle after a mission reset");
    if (longest_restore < 2 * DEPTH) fail("no long restore with the mission idle");
    if (max_dirty_words < DEPTH / 2) fail("the map never had half the array complemented");
    if (FORCED_SLOT_EN && n_forced == 0) fail("no forced slot");
    if (!FORCED_SLOT_EN && n_forced != 0) fail("forced slot in a build without them");
    $display("[%s] done: most complemented words %0d of %0d", NAME, max_dirty_words, DEPTH);
    done = 1'b1;
  end

  function automatic void fail(string reason);
    $display("[%s] ERROR: %s", NAME, reason);
    failed = 1'b1;
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: bench %s stopped at its first error", NAME));
  endfunction

endmodule
