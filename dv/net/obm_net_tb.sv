// Test network testbench

module obm_net_tb;
  import obm_pkg::*;

  parameter int unsigned NUM_ARRAYS = 4;
  parameter int unsigned RADIX = 4;

  localparam int unsigned LEVELS = obm_tree_levels(NUM_ARRAYS, RADIX);
  localparam int unsigned RANDOM_CYCLES = 40000;
  localparam int unsigned HISTORY = 64;
  localparam int unsigned WATCHDOG = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  obm_cmd_if root_cmd ();
  obm_evt_if root_evt ();
  obm_cmd_if leaf_cmd[NUM_ARRAYS] ();
  obm_evt_if leaf_evt[NUM_ARRAYS] ();

  obm_net #(
      .NUM_ARRAYS(NUM_ARRAYS),
      .RADIX     (RADIX)
  ) u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .root_cmd(root_cmd),
      .root_evt(root_evt),
      .leaf_cmd(leaf_cmd),
      .leaf_evt(leaf_evt)
  );

  always #5 clk = ~clk;

  // Flat views of the leaf links
  logic     [NUM_ARRAYS-1:0] leaf_valid;
  obm_evt_t [NUM_ARRAYS-1:0] leaf_data;
  logic     [NUM_ARRAYS-1:0] leaf_ready;
  logic     [NUM_ARRAYS-1:0] leaf_cmd_valid;
  obm_cmd_t [NUM_ARRAYS-1:0] leaf_cmd_data;

  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_leaf
    assign leaf_evt[k].valid = leaf_valid[k];
    assign leaf_evt[k].evt   = leaf_data[k];
    assign leaf_ready[k]     = leaf_evt[k].ready;
    assign leaf_cmd_valid[k] = leaf_cmd[k].valid;
    assign leaf_cmd_data[k]  = leaf_cmd[k].cmd;
  end

  // Scoreboard state
  int unsigned next_seq       [NUM_ARRAYS];
  int unsigned expect_seq     [NUM_ARRAYS];
  bit          fired          [NUM_ARRAYS];
  int unsigned sent_total;
  int unsigned received_total;
  int unsigned errors;
  int unsigned cycle;
  int unsigned leaf_rate;
  int unsigned root_rate;
  int unsigned cmd_rate;
  bit          cmd_hist_valid [   HISTORY];
  obm_cmd_t    cmd_hist       [   HISTORY];
  int unsigned cmd_sent;
  int unsigned cmd_seen       [NUM_ARRAYS];

  // Pack a per-leaf sequence number into the event fields
  function automatic obm_evt_t make_event(int unsigned leaf, int unsigned seq);
    obm_evt_t evt;
    evt.kind       = obm_evt_kind_e'(seq[1:0]);
    evt.array      = OBM_ARRAY_W'(leaf);
    evt.fail       = seq[2];
    evt.cause      = obm_cause_e'(seq[5:3]);
    evt.fail_mask  = seq[13:6];
    evt.first_pair = obm_cmp_e'(seq[16:14]);
    return evt;
  endfunction

  function automatic int unsigned event_seq(obm_evt_t evt);
    return {15'd0, evt.first_pair, evt.fail_mask, evt.cause, evt.fail, evt.kind};
  endfunction

  function automatic obm_cmd_t random_cmd();
    obm_cmd_t cmd;
    cmd.op          = obm_cmd_op_e'($urandom_range(2, 0));
    cmd.array       = OBM_ARRAY_W'($urandom_range(NUM_ARRAYS - 1, 0));
    cmd.mode        = obm_mode_e'($urandom_range(1, 0));
    cmd.force_en    = 1'($urandom_range(1, 0));
    cmd.force_wait  = OBM_FORCE_WAIT_W'($urandom);
    cmd.stall_limit = OBM_STALL_W'($urandom);
    return cmd;
  endfunction

  task automatic fail(string reason);
    errors++;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, reason);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: obm_net %0d errors, stopped at cycle %0d",
                                        errors, cycle));
  endtask

  // One tb step per cycle, at the falling edge
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

    // Leaves: retire, offer, hold until ready
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      if (!rst_n) begin
        if (leaf_ready[k]) fail($sformatf("leaf %0d ready during reset", k));
        fired[k] = 1'b0;
        leaf_valid[k] = 1'b0;
        continue;
      end
      if (fired[k]) begin
        leaf_valid[k] = 1'b0;
        next_seq[k]++;
        sent_total++;
      end
      if (!leaf_valid[k] && ($urandom_range(99, 0) < leaf_rate)) begin
        leaf_valid[k] = 1'b1;
        leaf_data[k]  = make_event(k, next_seq[k]);
      end
      fired[k] = leaf_valid[k] && leaf_ready[k];
    end

    // Root: take events at a random rate and check their order
    root_evt.ready = ($urandom_range(99, 0) < root_rate);
    if (rst_n && root_evt.valid && root_evt.ready) begin
      int unsigned leaf = int'(root_evt.evt.array);
      received_total++;
      if (leaf >= NUM_ARRAYS) begin
        fail($sformatf("event from unknown leaf %0d", leaf));
      end else if (event_seq(root_evt.evt) != expect_seq[leaf]) begin
        fail($sformatf(
             "leaf %0d event %0d arrived, expected %0d",
             leaf,
             event_seq(
                 root_evt.evt
             ),
             expect_seq[leaf]
             ));
        expect_seq[leaf] = event_seq(root_evt.evt) + 1;
      end else begin
        expect_seq[leaf]++;
      end
    end

    // Leaves see every root command LEVELS cycles later
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      int unsigned slot = (cycle + HISTORY - LEVELS) % HISTORY;
      if (leaf_cmd_valid[k] !== cmd_hist_valid[slot]) begin
        fail($sformatf(
             "leaf %0d command valid %0b, expected %0b", k, leaf_cmd_valid[k], cmd_hist_valid[slot]
             ));
      end else if (leaf_cmd_valid[k] && leaf_cmd_data[k] !== cmd_hist[slot]) begin
        fail($sformatf("leaf %0d command differs from the root", k));
      end
      if (leaf_cmd_valid[k]) cmd_seen[k]++;
    end
    root_cmd.valid = rst_n && ($urandom_range(99, 0) < cmd_rate);
    root_cmd.cmd = random_cmd();
    cmd_hist_valid[cycle%HISTORY] = root_cmd.valid;
    cmd_hist[cycle%HISTORY] = root_cmd.cmd;
    if (root_cmd.valid) cmd_sent++;
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // Wait until every offered event has reached the root
  task automatic drain();
    int unsigned waited = 0;
    leaf_rate = 0;
    root_rate = 100;
    cmd_rate  = 0;
    forever begin
      bit busy = 1'b0;
      for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
        if (leaf_valid[k] || fired[k] || expect_seq[k] != next_seq[k]) busy = 1'b1;
      end
      if (!busy) break;
      step();
      waited++;
      if (waited > 10 * NUM_ARRAYS + 1000) begin
        fail("events did not drain");
        break;
      end
    end
    run_cycles(LEVELS + 2);
  endtask

  initial begin
    int unsigned burst_cycles;
    int unsigned sent_before_reset;
    int unsigned burst_target;

    $display("obm_net_tb: NUM_ARRAYS %0d RADIX %0d LEVELS %0d", NUM_ARRAYS, RADIX, LEVELS);
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      next_seq[k] = 0;
      expect_seq[k] = 0;
      fired[k] = 1'b0;
      cmd_seen[k] = 0;
    end
    for (int unsigned s = 0; s < HISTORY; s++) cmd_hist_valid[s] = 1'b0;
    leaf_valid = '0;
    root_cmd.valid = 1'b0;
    root_evt.ready = 1'b0;
    leaf_rate = 0;
    root_rate = 100;
    cmd_rate = 0;
    run_cycles(4);
    rst_n = 1'b1;

    // Random traffic with back pressure at the root
    $display("phase: random events and commands, %0d cycles", RANDOM_CYCLES);
    for (int unsigned part = 0; part < 4; part++) begin
      leaf_rate = 5 + 20 * part;
      root_rate = 30 + 20 * part;
      cmd_rate  = 40;
      run_cycles(RANDOM_CYCLES / 4);
      $display("  leaf rate %0d%% root rate %0d%%: sent %0d received %0d errors %0d", leaf_rate,
               root_rate, sent_total, received_total, errors);
    end
    drain();
    $display("  drained: sent %0d received %0d", sent_total, received_total);

    // Burst from every leaf at once, as after a bist reset
    $display("phase: one event from every leaf in the same cycle");
    leaf_rate = 0;
    root_rate = 100;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      leaf_valid[k] = 1'b1;
      leaf_data[k]  = make_event(k, next_seq[k]);
      fired[k]      = leaf_ready[k];
    end
    burst_cycles = 0;
    burst_target = received_total + NUM_ARRAYS;
    while (received_total < burst_target) begin
      step();
      burst_cycles++;
      if (burst_cycles > 10 * NUM_ARRAYS + 100) begin
        fail("burst did not reach the root");
        break;
      end
    end
    $display("  last of %0d events reached the root after %0d cycles (settle window %0d)",
             NUM_ARRAYS, burst_cycles, NUM_ARRAYS + 16);
    if (burst_cycles > NUM_ARRAYS + 16) fail("burst slower than the settle window");
    drain();

    // Reset in mid-traffic drops what the tree holds
    $display("phase: reset under traffic");
    leaf_rate = 60;
    root_rate = 40;
    cmd_rate  = 50;
    run_cycles(500);
    sent_before_reset = sent_total;
    rst_n = 1'b0;
    for (int unsigned s = 0; s < HISTORY; s++) cmd_hist_valid[s] = 1'b0;
    run_cycles(3);
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) expect_seq[k] = next_seq[k];
    rst_n = 1'b1;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      if (leaf_ready[k]) fail($sformatf("leaf %0d ready in the first cycle after reset", k));
    end
    received_total = sent_total;
    run_cycles(2000);
    drain();
    $display("  after reset: sent %0d received %0d (reset at %0d)", sent_total, received_total,
             sent_before_reset);

    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      if (expect_seq[k] != next_seq[k]) fail($sformatf("leaf %0d events missing", k));
    end
    $display("commands: %0d sent, leaf 0 saw %0d", cmd_sent, cmd_seen[0]);
    if (errors == 0 && received_total == sent_total) begin
      $display("TEST PASSED: obm_net NUM_ARRAYS %0d RADIX %0d, %0d events", NUM_ARRAYS, RADIX,
               sent_total);
    end else begin
      $display("TEST FAILED: obm_net %0d errors, sent %0d received %0d", errors, sent_total,
               received_total);
    end
    $finish;
  end

endmodule
