// Controller register test sections

localparam logic [31:0] CAPS_EXPECTED = {
  8'd0,
  FAIL_LOG_EN ? 8'(LOG_DEPTH) : 8'd0,
  4'(RADIX),
  1'b0,
  1'(FAIL_LOG_EN),
  1'(FORCED_SLOT_EN),
  1'(EXTENDED_EN),
  8'(NUM_ARRAYS)
};
localparam logic [31:0] SLOT_CFG_RESET = 32'h0000_2000 | 32'(FORCED_SLOT_EN);
localparam logic [31:0] DCTRL_RESET = 32'h0008_0100;
localparam logic [31:0] PRIV = 3'b001;

// PREADY in reset, a transfer held across the release, and an access in the first cycle after it
task automatic test_reset_ready();
  logic [31:0] data;
  int unsigned waits;
  $display("[%0t] section: PREADY in reset", $time);
  wait_cycles(3);
  @(negedge clk);
  apb.psel = 1'b1;
  apb.paddr = GLOBAL | REG_ID;
  apb.pwrite = 1'b0;
  apb.pprot = PRIV;
  @(negedge clk);
  apb.penable = 1'b1;
  wait_cycles(4);
  rst_n = 1'b1;
  waits = 0;
  while (apb.pready !== 1'b1 && waits < 10) begin
    @(negedge clk);
    waits++;
  end
  if (apb.prdata !== OBM_ID_VALUE) fail($sformatf("ID across reset reads %08h", apb.prdata));
  if (waits != 2) fail($sformatf("transfer held across reset took %0d cycles, 2 expected", waits));
  @(negedge clk);
  host.idle();

  // Start an access in the first cycle after release
  apply_reset(5);
  host.idle_at = $time;
  host.read(GLOBAL | REG_ID, data);
  if (data !== OBM_ID_VALUE) fail($sformatf("ID in the first cycle after reset reads %08h", data));

  // A write held across a bist reset acts after the release
  host.expect_waits = -1;
  fork
    host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0301, 4'hF, PRIV);
    begin
      @(negedge clk);
      rst_n = 1'b0;
      wait_cycles(3);
      rst_n = 1'b1;
    end
  join
  host.expect_waits = 1;
  model_reset();
  host.check(GLOBAL | REG_CTRL, 32'h0000_0301, '1, "CTRL written across a reset");
  host.write(GLOBAL | REG_CTRL, 32'h0000_0400);
endtask

// Every register at its reset value
task automatic test_reset_values();
  $display("[%0t] section: reset values", $time);
  apply_reset(4);
  host.check(GLOBAL | REG_ID, OBM_ID_VALUE, '1, "ID");
  host.check(GLOBAL | REG_CAPS, CAPS_EXPECTED, '1, "CAPS");
  host.check(GLOBAL | REG_CTRL, 32'h0000_0400, '1, "CTRL");
  host.check(GLOBAL | REG_SLOT_CFG, SLOT_CFG_RESET, '1, "SLOT_CFG");
  host.check(GLOBAL | REG_STALL_LIMIT, 32'd4096, '1, "STALL_LIMIT");
  host.check(GLOBAL | REG_SCHED_CFG, 32'h0000_00FF, '1, "SCHED_CFG");
  host.check(GLOBAL | REG_STATUS, 32'h0, 32'hFF, "STATUS");
  host.check(GLOBAL | REG_LOG_POP, 32'h0, '1, "LOG_POP");
  host.check(GLOBAL | REG_ARRAY_EN, 32'((64'd1 << NUM_ARRAYS) - 1), '1, "ARRAY_EN[0]");
  for (int j = 1; j < 4; j++) host.check(GLOBAL | (REG_ARRAY_EN + 12'(4 * j)), 0, '1, "ARRAY_EN");
  for (int j = 0; j < 4; j++) begin
    host.check(GLOBAL | (REG_ARRAY_DUE + 12'(4 * j)), 0, '1, "ARRAY_DUE");
    host.check(GLOBAL | (REG_ARRAY_INFLIGHT + 12'(4 * j)), 0, '1, "ARRAY_INFLIGHT");
  end
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    host.check(dom_reg(d, REG_DCTRL), DCTRL_RESET, '1, "DCTRL");
    host.check(dom_reg(d, REG_PERIOD), 0, '1, "PERIOD");
    host.check(dom_reg(d, REG_IRQ_ENABLE), 0, '1, "IRQ_ENABLE");
    host.check(dom_reg(d, REG_DSTATUS), 0, '1, "DSTATUS");
  end
  check_model("reset values");

  // Leave the settle window and watch the timestamp run
  begin
    logic [31:0] first;
    logic [31:0] second;
    wait_cycles(NUM_ARRAYS + 20);
    host.check(GLOBAL | REG_STATUS, 32'h0, '1, "STATUS after settling");
    host.read(GLOBAL | REG_TIMESTAMP, first);
    host.read(GLOBAL | REG_TIMESTAMP, second);
    if (second - first != 3) fail($sformatf("TIMESTAMP moved by %0d in one transfer", second - first));
  end
endtask

// Read-write fields, clamps and read-only registers
task automatic test_access();
  $display("[%0t] section: access types", $time);
  host.write(GLOBAL | REG_CTRL, 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_CTRL, 32'h0000_1001, '1, "CTRL all ones");
  host.write(GLOBAL | REG_CTRL, 32'h0);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0100, '1, "CTRL cap 0");
  host.write(GLOBAL | REG_CTRL, 32'h0000_0500);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0500, '1, "CTRL cap 5");
  host.write(GLOBAL | REG_CTRL, 32'h0000_0400);

  host.write(GLOBAL | REG_SLOT_CFG, 32'h0);
  host.check(GLOBAL | REG_SLOT_CFG, 32'h0000_0100, '1, "SLOT_CFG zero");
  host.write(GLOBAL | REG_SLOT_CFG, 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_SLOT_CFG, 32'h0000_FF00 | 32'(FORCED_SLOT_EN), '1, "SLOT_CFG all ones");
  host.write(GLOBAL | REG_SLOT_CFG, 32'h0000_2001);

  host.write(GLOBAL | REG_STALL_LIMIT, 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_STALL_LIMIT, 32'h0000_FFFF, '1, "STALL_LIMIT");
  host.write(GLOBAL | REG_STALL_LIMIT, 32'd4096);
  host.write(GLOBAL | REG_SCHED_CFG, 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_SCHED_CFG, 32'hFFFF_00FF, '1, "SCHED_CFG");
  host.write(GLOBAL | REG_SCHED_CFG, 32'h0000_00FF);

  // Read-only registers ignore writes without an error
  host.write(GLOBAL | REG_ID, 32'h0);
  host.write(GLOBAL | REG_CAPS, 32'h0);
  host.write(GLOBAL | REG_STATUS, 32'hFFFF_FFFF);
  host.write(GLOBAL | REG_TIMESTAMP, 32'h0);
  host.write(GLOBAL | REG_LOG_ENTRY0, 32'hFFFF_FFFF);
  host.write(GLOBAL | REG_LOG_ENTRY1, 32'hFFFF_FFFF);
  host.write(GLOBAL | REG_ARRAY_INFLIGHT, 32'hFFFF_FFFF);
  host.write(GLOBAL | REG_ARRAY_STATUS, 32'hFFFF_FFFF);
  host.write(dom_reg(3, REG_DSTATUS), 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_ID, OBM_ID_VALUE, '1, "ID after write");
  host.check(GLOBAL | REG_CAPS, CAPS_EXPECTED, '1, "CAPS after write");
  host.check(GLOBAL | REG_ARRAY_INFLIGHT, 0, '1, "ARRAY_INFLIGHT after write");
  host.check(dom_reg(3, REG_DSTATUS), 0, '1, "DSTATUS after write");
  check_model("read-only writes");

  // Array enables keep absent arrays at 0
  host.write(GLOBAL | REG_ARRAY_EN, 32'h0);
  host.check(GLOBAL | REG_ARRAY_EN, 32'h0, '1, "ARRAY_EN cleared");
  host.write(GLOBAL | REG_ARRAY_EN, 32'hFFFF_FFFF);
  host.check(GLOBAL | REG_ARRAY_EN, 32'((64'd1 << NUM_ARRAYS) - 1), '1, "ARRAY_EN set");
  host.write(GLOBAL | (REG_ARRAY_EN + 12'h4), 32'hFFFF_FFFF);
  host.check(GLOBAL | (REG_ARRAY_EN + 12'h4), 32'h0, '1, "ARRAY_EN[1] absent");

  // Due is write-one-to-set and stays while the scheduler is off
  host.write(GLOBAL | REG_ARRAY_DUE, 32'h0000_0005);
  host.write(GLOBAL | REG_ARRAY_DUE, 32'h0);
  host.check(GLOBAL | REG_ARRAY_DUE, 32'h0000_0005, '1, "ARRAY_DUE");

  // Domain registers
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    host.write(dom_reg(d, REG_DCTRL), 32'hFFFF_FFFF);
    host.check(dom_reg(d, REG_DCTRL), 32'h00FF_1001 | (32'(EXTENDED_EN) << 1), '1, "DCTRL all ones");
    host.write(dom_reg(d, REG_DCTRL), 32'h0);
    host.check(dom_reg(d, REG_DCTRL), 32'h0000_0100, '1, "DCTRL zero");
    host.write(dom_reg(d, REG_DCTRL), 32'h0000_0900);
    host.check(dom_reg(d, REG_DCTRL), 32'h0000_0900, '1, "DCTRL weight 9");
    host.write(dom_reg(d, REG_DCTRL), DCTRL_RESET);
    host.write(dom_reg(d, REG_PERIOD), 32'hA5A5_5A5A ^ 32'(d));
    host.check(dom_reg(d, REG_PERIOD), 32'hA5A5_5A5A ^ 32'(d), '1, "PERIOD");
    host.write(dom_reg(d, REG_PERIOD), 32'hFFFF_FFFF);
    host.write(dom_reg(d, REG_IRQ_ENABLE), 32'hFFFF_FFFF);
    host.check(dom_reg(d, REG_IRQ_ENABLE), 32'h3, '1, "IRQ_ENABLE");
    host.write(dom_reg(d, REG_IRQ_ENABLE), 32'h0);
  end
  check_model("access types");
endtask

// Every CAP and WEIGHT field value, 0 reads back as 1 and values above 16 as 16
task automatic test_clamps();
  $display("[%0t] section: CAP and WEIGHT clamps", $time);
  for (int unsigned value = 0; value < 32; value++) begin
    int unsigned d = value % OBM_NUM_DOMAINS;
    int unsigned clamped = (value == 0) ? 1 : (value > 16) ? 16 : value;
    host.write(GLOBAL | REG_CTRL, 32'(value) << 8);
    host.check(GLOBAL | REG_CTRL, 32'(clamped) << 8, '1, $sformatf("CTRL cap %0d", value));
    host.write(dom_reg(d, REG_DCTRL), (32'(value) << 8) | 32'h0008_0000);
    host.check(dom_reg(d, REG_DCTRL), (32'(clamped) << 8) | 32'h0008_0000, '1, $sformatf(
               "DCTRL weight %0d", value));
  end

  // Restore the reset values
  host.write(GLOBAL | REG_CTRL, 32'h0000_0400);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) host.write(dom_reg(d, REG_DCTRL), DCTRL_RESET);
  check_model("clamps");
endtask

// Unmapped addresses and unprivileged writes
task automatic test_slverr();
  logic [15:0] unmapped[$] = '{
      16'h0030, 16'h003C, 16'h0070, 16'h0400, 16'h07FC, 16'h0800 + 16'(4 * NUM_ARRAYS), 16'h09FC,
      16'h0A00, 16'h0FFC, 16'h0002, 16'h0009, 16'h1020, 16'h1FFC, 16'h8020, 16'h9000, 16'hA004,
      16'hF000, 16'hFFFC
  };
  logic [31:0] data;
  $display("[%0t] section: PSLVERR", $time);
  foreach (unmapped[i]) begin
    host.read(unmapped[i], data, 1'b1);
    if (data !== 0) fail($sformatf("error read at %04h returns %08h", unmapped[i], data));
    host.write(unmapped[i], 32'hFFFF_FFFF, 1'b1);
  end
  host.check(GLOBAL | REG_CTRL, 32'h0000_0400, '1, "CTRL after unmapped writes");
  host.check(GLOBAL | REG_SLOT_CFG, SLOT_CFG_RESET, '1, "SLOT_CFG after unmapped writes");
  host.check(GLOBAL | REG_ARRAY_EN, 32'((64'd1 << NUM_ARRAYS) - 1), '1, "ARRAY_EN after unmapped writes");
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    host.check(dom_reg(d, REG_DCTRL), DCTRL_RESET, '1, "DCTRL after unmapped writes");
  end

  // Unprivileged writes fail and change nothing, reads pass at any protection
  host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0801, 4'hF, 3'b000, 1'b1);
  host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0801, 4'hF, 3'b110, 1'b1);
  host.write_strb(dom_reg(2, REG_DCTRL), 32'h0, 4'hF, 3'b010, 1'b1);
  host.write_strb(GLOBAL | REG_ID, 32'h0, 4'hF, 3'b000, 1'b1);
  host.write_strb(GLOBAL | REG_ARRAY_DUE, 32'h2, 4'hF, 3'b000, 1'b1);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0400, '1, "CTRL after unprivileged write");
  host.check(dom_reg(2, REG_DCTRL), DCTRL_RESET, '1, "DCTRL after unprivileged write");
  host.check(GLOBAL | REG_ARRAY_DUE, 32'h0000_0005, '1, "ARRAY_DUE after unprivileged write");
  host.default_prot = 3'b000;
  host.check(GLOBAL | REG_CAPS, CAPS_EXPECTED, '1, "CAPS unprivileged read");
  host.default_prot = 3'b111;
  host.write(GLOBAL | REG_SCHED_CFG, 32'h0000_00FF);
  host.default_prot = 3'b001;
endtask

// Byte strobes
task automatic test_strobes();
  $display("[%0t] section: PSTRB", $time);
  host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0C00, 4'b0001, PRIV);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0400, '1, "CTRL byte 0 only");
  host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0601, 4'b0010, PRIV);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0600, '1, "CTRL byte 1 only");
  host.write_strb(GLOBAL | REG_CTRL, 32'h0000_0401, 4'b0000, PRIV);
  host.check(GLOBAL | REG_CTRL, 32'h0000_0600, '1, "CTRL no strobe");
  host.write(GLOBAL | REG_CTRL, 32'h0000_0400);

  host.write_strb(dom_reg(5, REG_PERIOD), 32'h1122_3344, 4'b0101, PRIV);
  host.check(dom_reg(5, REG_PERIOD), 32'hFF22_FF44, '1, "PERIOD lanes 0 and 2");
  host.write_strb(dom_reg(5, REG_PERIOD), 32'h5566_7788, 4'b1010, PRIV);
  host.check(dom_reg(5, REG_PERIOD), 32'h5522_7744, '1, "PERIOD lanes 1 and 3");
  host.write(dom_reg(5, REG_PERIOD), 32'hFFFF_FFFF);

  host.write_strb(GLOBAL | REG_STALL_LIMIT, 32'h0000_AB00, 4'b0010, PRIV);
  host.check(GLOBAL | REG_STALL_LIMIT, 32'h0000_AB00, '1, "STALL_LIMIT byte 1");
  host.write(GLOBAL | REG_STALL_LIMIT, 32'd4096);
  host.write_strb(GLOBAL | REG_SCHED_CFG, 32'h1200_0034, 4'b1000, PRIV);
  host.check(GLOBAL | REG_SCHED_CFG, 32'h1200_00FF, '1, "SCHED_CFG byte 3");
  host.write(GLOBAL | REG_SCHED_CFG, 32'h0000_00FF);

  host.write_strb(dom_reg(6, REG_DCTRL), 32'h0033_1F03, 4'b0100, PRIV);
  host.check(dom_reg(6, REG_DCTRL), 32'h0033_0100, '1, "DCTRL byte 2");
  host.write(dom_reg(6, REG_DCTRL), DCTRL_RESET);

  host.write_strb(GLOBAL | REG_ARRAY_EN, 32'h0, 4'b1110, PRIV);
  host.check(GLOBAL | REG_ARRAY_EN, 32'((64'd1 << NUM_ARRAYS) - 1), '1, "ARRAY_EN upper lanes");
  host.write_strb(GLOBAL | REG_ARRAY_DUE, 32'h0000_0002, 4'b1110, PRIV);
  host.check(GLOBAL | REG_ARRAY_DUE, 32'h0000_0005, '1, "ARRAY_DUE upper lanes");
endtask

// A SLOT_CFG or STALL_LIMIT write sends CONFIG
task automatic test_config();
  int unsigned seen;
  $display("[%0t] section: CONFIG", $time);
  seen = configs;
  host.write(GLOBAL | REG_SLOT_CFG, 32'h0000_4000);
  wait_cycles(4);
  if (configs != seen + 1) fail($sformatf("%0d CONFIG commands after SLOT_CFG", configs - seen));
  if (last_config.force_en !== 1'b0 || last_config.force_wait !== 8'h40 || last_config.stall_limit !== 16'd4096)
    fail("CONFIG after SLOT_CFG carries the wrong fields");
  host.write(GLOBAL | REG_STALL_LIMIT, 32'd100);
  wait_cycles(4);
  if (configs != seen + 2) fail("no CONFIG after STALL_LIMIT");
  if (last_config.stall_limit !== 16'd100 || last_config.force_wait !== 8'h40)
    fail("CONFIG after STALL_LIMIT carries the wrong fields");
  host.write(GLOBAL | REG_SLOT_CFG, 32'h0000_2001);
  host.write(GLOBAL | REG_STALL_LIMIT, 32'd4096);
  host.write(GLOBAL | REG_SCHED_CFG, 32'h0000_00FF);
  wait_cycles(4);
  if (configs != seen + 4) fail("CONFIG count wrong after restoring the defaults");
endtask

// Terminal events of every kind
task automatic test_events();
  int unsigned seen;
  $display("[%0t] section: events", $time);
  host.write(GLOBAL | REG_CTRL, 32'h0000_1001);
  foreach (DOMAIN[k]) begin
    if (k < NUM_ARRAYS) host.write(dom_reg(DOMAIN[k], REG_DCTRL), DCTRL_RESET | 32'h1);
  end

  // Arrays 0 and 2 were left due
  for (int t = 0; t < 200 && !(inflight[0] && inflight[2]); t++) @(negedge clk);
  if (!(inflight[0] && inflight[2])) fail("arrays 0 and 2 did not start");
  host.check(GLOBAL | REG_ARRAY_INFLIGHT, 32'h5, '1, "ARRAY_INFLIGHT");
  host.check(GLOBAL | REG_ARRAY_DUE, 32'h0, '1, "ARRAY_DUE after START");
  host.check(GLOBAL | REG_STATUS, 32'h2, '1, "STATUS in flight");
  host.check(dom_reg(1, REG_DSTATUS), 32'h1, '1, "DSTATUS[1]");
  check_model("two runs started");
  send(make_evt(EVT_DONE, 0));
  send(make_evt(EVT_DONE, 2, 1'b1, CAUSE_NONE, 8'h0A));
  wait_cycles(2);
  check_model("pass and fail");

  run(make_evt(EVT_DONE, 3));
  run(make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT));
  run(make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_SOFT, 8'h30));
  run(make_evt(EVT_DONE, 5, 1'b1, CAUSE_NONE, 8'h80));
  check_model("aborts");

  // Retried arrays come back on their own
  seen = starts[5];
  run(make_evt(EVT_ABORTED, 5, 1'b0, CAUSE_MISSION_WRITE, 8'h01));
  wait_restart(5, seen + 1);
  check_model("mission-write abort and retry");
  send(make_evt(EVT_DONE, 5));
  seen = starts[0];
  run(make_evt(EVT_PARKED, 0, 1'b0, CAUSE_STALLED));
  check_model("parked");
  wait_restart(0, seen + 1);
  send(make_evt(EVT_ABORTED, 0, 1'b0, CAUSE_STALLED));
  wait_restart(0, seen + 2);
  send(make_evt(EVT_DONE, 0));
  wait_cycles(2);
  check_model("stalled retry");

  // Counter clears need a strobe
  host.write_strb(dom_reg(0, REG_RUN_COUNT), 32'h0, 4'b0000, PRIV);
  host.write_strb(dom_reg(0, REG_ABORT_COUNT), 32'h0, 4'b0000, 3'b000, 1'b1);
  check_model("clear without strobe");
  host.write_strb(dom_reg(0, REG_RUN_COUNT), 32'h0, 4'b0100, PRIV);
  host.write_strb(dom_reg(0, REG_ABORT_COUNT), 32'h0, 4'b1000, PRIV);
  host.write_strb(dom_reg(1, REG_FAIL_COUNT), 32'h0, 4'b0001, PRIV);
  check_model("counter clears");
endtask

// Consecutive aborts and the starved flag
task automatic test_starve();
  int unsigned seen;
  $display("[%0t] section: starvation", $time);
  host.write(dom_reg(1, REG_DCTRL), 32'h0003_0101);
  host.write(dom_reg(1, REG_IRQ_STATUS), 32'h3);
  run(make_evt(EVT_DONE, 1));
  for (int i = 0; i < 2; i++) run(make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_SOFT));
  check_model("two aborts");
  run(make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_SOFT));
  check_model("starved at the limit");
  host.write(dom_reg(1, REG_IRQ_STATUS), 32'h2);
  run(make_evt(EVT_ABORTED, 2, 1'b0, CAUSE_SOFT));
  run(make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_SOFT));
  check_model("already starved");

  // A parked restore of a starved array fails but raises no new STARVED
  seen = starts[1];
  run(make_evt(EVT_PARKED, 1, 1'b0, CAUSE_STALLED, 8'h08));
  wait_restart(1, seen + 1);
  check_model("parked while starved");
  send(make_evt(EVT_DONE, 1, 1'b1, CAUSE_NONE, 8'h04));
  wait_cycles(2);
  check_model("failing run clears starved");

  // Limit 0 never starves, and the streak saturates
  host.write(dom_reg(2, REG_DCTRL), 32'h0000_0101);
  for (int i = 0; i < 258; i++) run(make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT));
  check_model("saturated streak");
  host.write(dom_reg(2, REG_DCTRL), 32'h00FF_0101);
  run(make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT));
  check_model("limit below the streak");
  run(make_evt(EVT_DONE, 4));
  host.write(dom_reg(1, REG_DCTRL), DCTRL_RESET | 32'h1);
  host.write(dom_reg(2, REG_DCTRL), DCTRL_RESET | 32'h1);
  check_model("starvation done");
endtask

// Interrupt lines
task automatic test_irq();
  $display("[%0t] section: interrupts", $time);
  clear_all();
  check_model("cleared");
  host.write(dom_reg(7, REG_IRQ_ENABLE), 32'h1);
  run(make_evt(EVT_ABORTED, 3, 1'b0, CAUSE_SOFT, 8'h40));
  if (irq !== 8'h80) fail($sformatf("irq %02h after a fail in domain 7", irq));
  check_model("fail interrupt");
  host.write_strb(dom_reg(7, REG_IRQ_STATUS), 32'h1, 4'b1110, PRIV);
  host.write(dom_reg(7, REG_IRQ_STATUS), 32'h2);
  if (irq !== 8'h80) fail("irq dropped by a write of 0 to its status bit");
  check_model("W1C without effect");
  host.write(dom_reg(7, REG_IRQ_ENABLE), 32'h2);
  if (irq !== 8'h00) fail("irq high with its enable cleared");
  host.write(dom_reg(7, REG_IRQ_ENABLE), 32'h1);
  host.write(dom_reg(7, REG_IRQ_STATUS), 32'h1);
  if (irq !== 8'h00) fail("irq high after W1C");
  check_model("W1C");

  host.write(dom_reg(0, REG_DCTRL), 32'h0001_0101);
  host.write(dom_reg(0, REG_IRQ_ENABLE), 32'h2);
  run(make_evt(EVT_ABORTED, 5, 1'b0, CAUSE_SOFT));
  if (irq !== 8'h01) fail($sformatf("irq %02h after starvation in domain 0", irq));
  check_model("starved interrupt");
  run(make_evt(EVT_DONE, 5));
  host.write(dom_reg(0, REG_DCTRL), DCTRL_RESET | 32'h1);
  host.write(dom_reg(0, REG_IRQ_STATUS), 32'h3);
  host.write(dom_reg(0, REG_IRQ_ENABLE), 32'h0);
  host.write(dom_reg(7, REG_IRQ_ENABLE), 32'h0);
  check_model("interrupts done");
endtask

// Fail log fill, overflow and drain
task automatic test_log();
  $display("[%0t] section: fail log", $time);
  for (int i = 0; i < 20; i++) pop_log();
  host.write(GLOBAL | REG_LOG_STATUS, 32'h100);
  check_model("log empty");
  for (int i = 0; i < LOG_DEPTH + 2; i++) begin
    int unsigned k = (i * 5 + 1) % NUM_ARRAYS;
    if (i % 3 == 0) run(make_evt(EVT_ABORTED, k, 1'b0, CAUSE_SOFT, 8'(1 << (i % 8))));
    else run(make_evt(EVT_DONE, k, 1'b1, CAUSE_NONE, 8'(8'hC1 << (i % 3))));
    if (i == 3 || i == LOG_DEPTH - 1 || i == LOG_DEPTH + 1) check_model($sformatf("log entry %0d", i));
  end

  // Pops that must not act
  host.write_strb(GLOBAL | REG_LOG_POP, 32'h1, 4'b1110, PRIV);
  host.write(GLOBAL | REG_LOG_POP, 32'h2);
  host.write_strb(GLOBAL | REG_LOG_POP, 32'h1, 4'hF, 3'b000, 1'b1);
  host.write_strb(GLOBAL | REG_LOG_STATUS, 32'h100, 4'b0001, PRIV);
  check_model("ignored pops");

  // Drain in order
  for (int i = 0; i < LOG_DEPTH + 1; i++) begin
    pop_log();
    if (i % 4 == 0 || i >= LOG_DEPTH - 1) check_log_head($sformatf("drain %0d", i));
  end
  host.write(GLOBAL | REG_LOG_STATUS, 32'h100);
  check_model("log drained");
  clear_all();
endtask

// Software and hardware meet in one cycle. The event is driven offset cycles after the
// write's setup cycle, so offset 1 lands in the cycle where the write acts.
task automatic collide(input logic [15:0] addr, input logic [31:0] data, input obm_evt_t e,
                       input int unsigned offset);
  start_array(e.array);
  wait_cycles(3);
  fork
    host.write(addr, data);
    begin
      @(negedge clk);
      repeat (offset) @(negedge clk);
      evt.valid = 1'b1;
      evt.evt = e;
      @(negedge clk);
      evt.valid = 1'b0;
      evt.evt = '0;
    end
  join
  wait_cycles(3);
endtask

task automatic test_collisions();
  obm_evt_t e;
  logic [31:0] data;
  $display("[%0t] section: collisions", $time);
  for (int offset = 0; offset < 4; offset++) begin
    collide(dom_reg(7, REG_RUN_COUNT), 32'h0, make_evt(EVT_DONE, 3), offset);
    host.read(dom_reg(7, REG_RUN_COUNT), data);
    if (data !== 32'(offset >= 1)) fail($sformatf("RUN_COUNT %0d after a clear at offset %0d", data, offset));
    collide(dom_reg(7, REG_IRQ_STATUS), 32'h1, make_evt(EVT_DONE, 3, 1'b1, CAUSE_NONE, 8'h02), offset);
    host.read(dom_reg(7, REG_IRQ_STATUS), data);
    if (data[0] !== (offset >= 1)) fail($sformatf("IRQ_STATUS %0d after W1C at offset %0d", data, offset));
    check_model($sformatf("counter and W1C collisions at offset %0d", offset));
  end

  if (FAIL_LOG_EN) begin
    for (int offset = 0; offset < 4; offset++) begin
      while (model_log.size() < LOG_DEPTH) run(make_evt(EVT_DONE, 4, 1'b1, CAUSE_NONE, 8'h10));
      if (!model_overflow) run(make_evt(EVT_DONE, 4, 1'b1, CAUSE_NONE, 8'h08));
      collide(GLOBAL | REG_LOG_STATUS, 32'h100, make_evt(EVT_DONE, 4, 1'b1, CAUSE_NONE, 8'h20), offset);
      check_model($sformatf("overflow clear and drop at offset %0d", offset));
      host.write(GLOBAL | REG_LOG_STATUS, 32'h100);
      collide(GLOBAL | REG_LOG_POP, 32'h1, make_evt(EVT_DONE, 5, 1'b1, CAUSE_NONE, 8'h40), offset);
      check_model($sformatf("pop and push at offset %0d", offset));
      for (int i = 0; i < LOG_DEPTH; i++) begin
        check_log_head("drain after collision");
        pop_log();
      end
      host.write(GLOBAL | REG_LOG_STATUS, 32'h100);
    end
  end
  clear_all();
  check_model("collisions");
endtask

// Counter saturation and clears at the top
localparam logic [31:0] COUNT_TOP = 32'hFFFF_FFFF;
localparam logic [31:0] COUNT_PRELOAD = 32'hFFFF_FFFC;
localparam logic [31:0] STREAK_MASK = 32'h0FF8_0000;

function automatic logic [11:0] count_offset(obm_count_e c);
  unique case (c)
    COUNT_RUN: return REG_RUN_COUNT;
    COUNT_ABORT: return REG_ABORT_COUNT;
    default: return REG_FAIL_COUNT;
  endcase
endfunction

function automatic logic [15:0] status_reg(int unsigned k);
  return GLOBAL | (REG_ARRAY_STATUS + 12'(4 * k));
endfunction

// Count from the preload past the top, alternating two events
task automatic saturate_count(int unsigned d, obm_count_e c, obm_evt_t first, obm_evt_t second,
                              string name);
  logic [15:0] addr = dom_reg(d, count_offset(c));
  preload_count(d, c, COUNT_PRELOAD);
  host.check(addr, COUNT_PRELOAD, '1, {name, " preloaded"});
  for (int i = 1; i <= 6; i++) begin
    run((i % 2 == 1) ? first : second);
    host.check(addr, (i >= 3) ? COUNT_TOP : COUNT_PRELOAD + 32'(i), '1, $sformatf(
               "%s after %0d events", name, i));
  end
  host.check(addr, COUNT_TOP, '1, {name, " read again"});
  check_model({name, " at the top"});
endtask

// Clear a full counter alone, then in the cycle of an increment
task automatic clear_count_at_top(int unsigned d, obm_count_e c, obm_evt_t e, string name);
  logic [15:0] addr = dom_reg(d, count_offset(c));
  host.write_strb(addr, 32'hFFFF_FFFF, 4'b1000, PRIV);
  host.check(addr, 32'd0, '1, {name, " cleared at the top"});
  check_model({name, " cleared"});

  preload_count(d, c, COUNT_TOP - 1);
  run(e);
  host.check(addr, COUNT_TOP, '1, {name, " back at the top"});
  collide(addr, 32'h0, e, 1);
  if (clear_cycle != event_cycle)
    fail($sformatf(
         "%s cleared in cycle %0d, incremented in cycle %0d", name, clear_cycle, event_cycle));
  host.check(addr, 32'd1, '1, {name, " cleared with an increment"});
  run(e);
  host.check(addr, 32'd2, '1, {name, " counting after the clear"});
  check_model({name, " cleared with an increment"});
endtask

task automatic test_saturation();
  int unsigned seen;
  obm_evt_t pass;
  obm_evt_t failed;
  obm_evt_t aborted;
  $display("[%0t] section: counter saturation", $time);
  clear_all();
  host.write(dom_reg(1, REG_DCTRL), 32'h00FF_0101);
  host.write(dom_reg(2, REG_DCTRL), 32'h0000_0101);

  // Give domain 0 counts and a FAIL status to keep
  run(make_evt(EVT_DONE, 5, 1'b1, CAUSE_NONE, 8'h01));
  run(make_evt(EVT_ABORTED, 0, 1'b0, CAUSE_SOFT));
  check_model("saturation start");

  // Run the streak of array 2 to 255, where its limit of 255 starves it
  preload_consec(2, 8'd252);
  host.check(status_reg(2), 32'(252) << 20, STREAK_MASK, "CONSEC_ABORTS[2] preloaded");
  for (int i = 1; i <= 4; i++) begin
    int unsigned streak = (252 + i > 255) ? 255 : 252 + i;
    if (i == 4) host.write(dom_reg(1, REG_IRQ_STATUS), 32'h2);
    run(make_evt(EVT_ABORTED, 2, 1'b0, CAUSE_SOFT));
    host.check(status_reg(2), (32'(streak) << 20) | (32'(streak == 255) << 19), STREAK_MASK,
               $sformatf("CONSEC_ABORTS[2] after %0d aborts", i));
    host.check(dom_reg(1, REG_IRQ_STATUS), 32'(i == 3) << 1, 32'h2, $sformatf(
               "STARVED[1] after %0d aborts", i));
  end

  // Hold the streak at 255 through a PARKED and its retry
  seen = starts[2];
  run(make_evt(EVT_PARKED, 2, 1'b0, CAUSE_STALLED));
  wait_restart(2, seen + 1);
  send(make_evt(EVT_ABORTED, 2, 1'b0, CAUSE_SOFT));
  wait_cycles(2);
  host.check(status_reg(2), STREAK_MASK, STREAK_MASK, "CONSEC_ABORTS[2] held at 255");
  host.check(dom_reg(1, REG_IRQ_STATUS), 32'h0, 32'h2, "STARVED[1] not raised again");
  check_model("streak at 255");

  // Saturate one counter in each of three domains
  pass   = make_evt(EVT_DONE, 3);
  failed = make_evt(EVT_DONE, 3, 1'b1, CAUSE_NONE, 8'h02);
  saturate_count(7, COUNT_RUN, pass, failed, "RUN_COUNT[7]");
  aborted = make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT);
  failed  = make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT, 8'h20);
  saturate_count(2, COUNT_ABORT, aborted, failed, "ABORT_COUNT[2]");
  failed  = make_evt(EVT_DONE, 1, 1'b1, CAUSE_NONE, 8'h08);
  aborted = make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_SOFT, 8'h80);
  saturate_count(1, COUNT_FAIL, failed, aborted, "FAIL_COUNT[1]");

  // Count on in domain 0 beside the full counters
  run(make_evt(EVT_DONE, 5));
  run(make_evt(EVT_ABORTED, 0, 1'b0, CAUSE_SOFT, 8'h04));
  host.check(dom_reg(0, REG_RUN_COUNT), 32'd2, '1, "RUN_COUNT[0] beside full counters");
  host.check(dom_reg(0, REG_ABORT_COUNT), 32'd2, '1, "ABORT_COUNT[0] beside full counters");
  host.check(dom_reg(0, REG_FAIL_COUNT), 32'd2, '1, "FAIL_COUNT[0] beside full counters");
  host.check(dom_reg(0, REG_IRQ_STATUS), 32'h1, '1, "IRQ_STATUS[0] beside full counters");
  for (int d = 3; d < 7; d++) begin
    host.check(dom_reg(d, REG_RUN_COUNT), 32'd0, '1, $sformatf("RUN_COUNT[%0d] idle", d));
    host.check(dom_reg(d, REG_ABORT_COUNT), 32'd0, '1, $sformatf("ABORT_COUNT[%0d] idle", d));
    host.check(dom_reg(d, REG_FAIL_COUNT), 32'd0, '1, $sformatf("FAIL_COUNT[%0d] idle", d));
    host.check(dom_reg(d, REG_IRQ_STATUS), 32'd0, '1, $sformatf("IRQ_STATUS[%0d] idle", d));
  end
  check_model("three counters at the top");

  // Clear each full counter
  clear_count_at_top(7, COUNT_RUN, make_evt(EVT_DONE, 3), "RUN_COUNT[7]");
  clear_count_at_top(2, COUNT_ABORT, make_evt(EVT_ABORTED, 4, 1'b0, CAUSE_SOFT), "ABORT_COUNT[2]");
  clear_count_at_top(1, COUNT_FAIL, make_evt(EVT_DONE, 1, 1'b1, CAUSE_NONE, 8'h08),
                     "FAIL_COUNT[1]");

  // End the streak of array 2 with a DONE
  run(make_evt(EVT_DONE, 2));
  host.check(status_reg(2), 32'h0, STREAK_MASK, "CONSEC_ABORTS[2] after DONE");
  host.write(dom_reg(1, REG_DCTRL), DCTRL_RESET | 32'h1);
  host.write(dom_reg(2, REG_DCTRL), DCTRL_RESET | 32'h1);
  clear_all();
  check_model("saturation done");
endtask

// Bist reset release with restoring arrays
task automatic test_bist_restore();
  $display("[%0t] section: restore after bist reset", $time);
  apply_reset(4);
  wait_cycles(2);
  send(make_evt(EVT_RESTORING, 1));
  send(make_evt(EVT_RESTORING, 3));
  wait_cycles(2);
  check_model("restoring");
  host.check(GLOBAL | REG_ARRAY_INFLIGHT, 32'h0A, '1, "ARRAY_INFLIGHT of restoring arrays");
  send(make_evt(EVT_ABORTED, 1, 1'b0, CAUSE_BIST_RESET));
  send(make_evt(EVT_PARKED, 3, 1'b0, CAUSE_STALLED));
  wait_cycles(2);
  check_model("restore ends");
  host.check(GLOBAL | REG_ARRAY_INFLIGHT, 32'h0, '1, "ARRAY_INFLIGHT after restores");
endtask
