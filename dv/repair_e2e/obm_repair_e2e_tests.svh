// Repair end-to-end tests, included in the testbench top

// Register offsets
localparam logic [15:0] REG_CAPS = 16'h004;
localparam logic [15:0] REG_FUSE_CAPS = 16'h008;
localparam logic [15:0] REG_CHAIN_LEN = 16'h00C;
localparam logic [15:0] REG_STATUS = 16'h010;
localparam logic [15:0] REG_CMD = 16'h014;
localparam logic [15:0] REG_UNLOCK = 16'h018;
localparam logic [15:0] REG_IRQ_STATUS = 16'h01C;
localparam logic [15:0] REG_IRQ_ENABLE = 16'h020;
localparam logic [15:0] REG_ERR_STATUS = 16'h024;
localparam logic [15:0] REG_ANALYSES = 16'h030;
localparam logic [15:0] REG_UNREPAIRABLE = 16'h034;
localparam logic [15:0] REG_STREAM_ERRORS = 16'h038;
localparam logic [15:0] REG_RECORDS = 16'h03C;
localparam logic [15:0] REG_VERIFY_FAILS = 16'h040;
localparam logic [15:0] REG_CHAIN_LOADS = 16'h044;
localparam logic [15:0] WINDOW = 16'h1000;

localparam int unsigned CMD_CHAIN_LOAD = 1;
localparam int unsigned CMD_PROGRAM = 2;

// Register access
task automatic reg_read(input logic [15:0] addr, output logic [31:0] data);
  apb.read(addr, data);
endtask

task automatic reg_check(input logic [15:0] addr, input logic [31:0] expected, input string what,
                         input logic [31:0] mask = '1);
  logic [31:0] data;
  apb.read(addr, data);
  if ((data & mask) !== (expected & mask))
    fail($sformatf("%s reads 0x%08h, 0x%08h expected", what, data & mask, expected & mask));
endtask

// Table window read, 2 to 4 wait states
task automatic window_read(input int unsigned mem, input int unsigned offset,
                           output logic [31:0] data);
  obm_apb_result_t result;
  apb.expect_waits = -1;
  apb.xfer(1'b0, WINDOW + 16'(32 * mem + offset), '0, 4'h0, 3'b001, result);
  apb.expect_waits = 1;
  data = result.rdata;
  if (result.slverr) fail($sformatf("window read of memory %0d offset %0d PSLVERR", mem, offset));
  if (result.waits < 2 || result.waits > 4)
    fail($sformatf("window read of memory %0d took %0d wait states", mem, result.waits));
endtask

// Compare the table window with the prediction
task automatic check_table(input string where);
  int unsigned mismatches = 0;
  for (int k = 0; k < mem_count; k++) begin
    for (int offset = 0; offset <= 4 * window_last; offset += 4) begin
      logic [31:0] data;
      window_read(k, offset, data);
      if (data !== pred.window_word(k, offset)) begin
        mismatches++;
        fail($sformatf(
             "%s: memory %0d window 0x%02h reads 0x%08h, 0x%08h expected",
             where,
             k,
             offset,
             data,
             pred.window_word(
                 k, offset
             )
             ));
      end
    end
  end
  if (mismatches != 0) begin
    for (int k = 0; k < mem_count; k++)
    note($sformatf("  predicted memory %0d: %s", k, pred.row_text(pred.exp_row[k])));
  end else begin
    note($sformatf("%s: table matches the prediction", where));
  end
endtask

task automatic check_counters(input string where);
  reg_check(REG_ANALYSES, pred.exp_analyses, {where, ": ANALYSES"});
  reg_check(REG_UNREPAIRABLE, pred.exp_unrepairable, {where, ": UNREPAIRABLE"});
  reg_check(REG_STREAM_ERRORS, pred.exp_stream_errors, {where, ": STREAM_ERRORS"});
  reg_check(REG_RECORDS, pred.exp_records, {where, ": RECORDS"});
  reg_check(REG_VERIFY_FAILS, 0, {where, ": VERIFY_FAILS"});
  reg_check(REG_CHAIN_LOADS, pred.exp_chain_loads, {where, ": CHAIN_LOADS"});
  reg_check(REG_ERR_STATUS, pred.exp_err, {where, ": ERR_STATUS"});
  reg_check(REG_IRQ_STATUS, 32'(pred.exp_irq), {where, ": IRQ_STATUS"});
endtask

// Clear every interrupt and error bit
task automatic clear_status();
  apb.write(REG_IRQ_STATUS, 32'h3F);
  apb.write(REG_ERR_STATUS, 32'hFFFF_FFFF);
  pred.exp_irq = '0;
  pred.exp_err = '0;
endtask

task automatic check_fuses(input string where);
  int unsigned mismatches = 0;
  for (int w = 0; w < fuse_words; w++) begin
    if (u_fuse.peek(w) !== pred.exp_fuse[w]) begin
      mismatches++;
      fail($sformatf(
           "%s: fuse word %0d holds 0x%08h, 0x%08h expected",
           where,
           w,
           u_fuse.peek(
               w
           ),
           pred.exp_fuse[w]
           ));
    end
  end
  reg_check(REG_STATUS, pred.exp_fuse_next << 16, {where, ": STATUS.FUSE_NEXT"}, 32'hFFFF_0000);
  if (u_fuse.errors != 0)
    fail($sformatf("%s: fuse model saw %0d timing errors", where, u_fuse.errors));
  if (mismatches == 0)
    note($sformatf("%s: %0d fuse words as predicted", where, pred.exp_fuse_next));
endtask

// Poll STATUS until the loader is idle
task automatic wait_idle(input string what, input int unsigned limit = 100_000);
  logic [31:0] status;
  int unsigned start = cycle;
  do begin
    reg_read(REG_STATUS, status);
  end while (status[2:0] != OBR_LSTATE_IDLE && cycle - start < limit);
  if (status[2:0] != OBR_LSTATE_IDLE)
    fail($sformatf("%s did not end within %0d cycles", what, limit));
  else note($sformatf("%s ended after %0d cycles", what, cycle - start));
endtask

// Hold the block in reset; no port takes a transfer meanwhile
task automatic hold_reset(input int unsigned cycles);
  int unsigned ready_cycles = 0;
  rst_n = 1'b0;
  repeat (cycles) begin
    @(negedge clk);
    if (fs_ready !== 1'b0 || apb_if.pready !== 1'b0) ready_cycles++;
  end
  if (ready_cycles != 0)
    fail($sformatf("fs_ready_o or pready_o high in %0d cycles of a reset", ready_cycles));
endtask

// Boot after the block reset is released
task automatic wait_boot(input string what);
  int unsigned start = cycle;
  int unsigned not_ready_errors = 0;
  @(negedge clk);
  if (repair_ready !== 1'b0)
    fail($sformatf("%s: repair_ready_o high at the start of the boot", what));
  while (repair_ready !== 1'b1 && cycle - start < 100_000) begin
    if (fs_ready !== 1'b0) not_ready_errors++;
    @(negedge clk);
  end
  if (not_ready_errors != 0)
    fail($sformatf("%s: fs_ready_o high in %0d cycles of the boot", what, not_ready_errors));
  if (repair_ready !== 1'b1) begin
    fail($sformatf("%s: no repair_ready_o within 100000 cycles", what));
    return;
  end
  note($sformatf("%s: boot ended after %0d cycles", what, cycle - start));
  apb.align();
  reg_check(REG_STATUS, 32'h0000_0009, {what, ": STATUS.STATE and READY"}, 32'h0000_001F);
endtask

task automatic cold_boot();
  note("cold boot, segments and block in reset");
  @(negedge clk);
  seg_rst_n = 1'b0;
  hold_reset(8);
  seg_rst_n = 1'b1;
  hold_reset(2);
  rst_n = 1'b1;
  pred.predict_segment_reset();
  pred.predict_boot();
  wait_boot("cold boot");
endtask

task automatic block_reset();
  note("block reset, segments kept");
  @(negedge clk);
  hold_reset(8);
  rst_n = 1'b1;
  pred.predict_boot();
  wait_boot("block reset");
endtask

// Apply the records the block took, in order. A CLEAR frees the slots after the records
// taken up to and including the cycle of its write.
function automatic void apply_commands();
  while (cmd_marks.size() != 0 && cmd_marks[0].taken <= applied_total) begin
    if (cmd_marks[0].data == 32'h4) pred.slots.delete();
    void'(cmd_marks.pop_front());
  end
endfunction

function automatic void consume();
  apply_commands();
  while (u_engine.taken_log.size() != 0) begin
    pred.predict_record(u_engine.taken_log.pop_front());
    applied_total++;
    apply_commands();
  end
endfunction

// Poll STATUS.SLOTS until the closing slots have written their results
task automatic wait_slots(input int unsigned expected);
  logic [31:0] status;
  int unsigned polls = 0;
  do begin
    reg_read(REG_STATUS, status);
    polls++;
  end while (status[12:8] != expected && polls < 100);
  if (status[12:8] != expected)
    fail($sformatf("STATUS.SLOTS reads %0d, %0d expected", status[12:8], expected));
endtask

// Test a set of memories through the engine, analyzed by the block
task automatic bist(input bit [E2E_MEMS-1:0] memories, input string what,
                    output int unsigned fails[E2E_MEMS]);
  string text = "";
  u_engine.run(memories);
  consume();
  wait_slots(0);
  for (int k = 0; k < mem_count; k++) begin
    fails[k] = memories[k] ? u_engine.fails[k] : 0;
    if (memories[k]) text = {text, $sformatf(" m%0d:%0d", k, fails[k])};
  end
  note($sformatf("%s: fails per memory%s", what, text));
endtask

// Every memory of the set shows fails exactly when it is in the failing set
function automatic void expect_fails(input int unsigned fails[E2E_MEMS],
                                     input bit [E2E_MEMS-1:0] memories,
                                     input bit [E2E_MEMS-1:0] failing, input string what);
  for (int k = 0; k < mem_count; k++) begin
    if (!memories[k]) continue;
    if (failing[k] && fails[k] == 0) fail($sformatf("%s: memory %0d shows no fail", what, k));
    if (!failing[k] && fails[k] != 0)
      fail($sformatf("%s: memory %0d shows %0d fails, 0 expected", what, k, fails[k]));
  end
endfunction

// The stream is held while an operation runs
task automatic check_held(input string what);
  repeat (3) begin
    @(negedge clk);
    if (fs_ready !== 1'b0) fail($sformatf("%s: fs_ready_o high while the operation runs", what));
  end
  apb.align();
endtask

// Poll STATUS until the loader is idle while watching the stream. fs_ready_o must stay low
// up to the last STATUS read that still showed the operation, less one cycle of slack for the
// register read.
task automatic wait_idle_held(input string what, input int unsigned limit = 100_000);
  logic [31:0] status;
  int unsigned start = cycle;
  int unsigned last_busy = cycle;
  int first_ready = -1;
  bit done = 1'b0;
  fork
    begin
      while (!done) begin
        @(negedge clk);
        #(HALF_PERIOD - 1);
        if (fs_ready !== 1'b0 && first_ready < 0) first_ready = int'(cycle);
      end
    end
    begin
      do begin
        reg_read(REG_STATUS, status);
        if (status[2:0] != OBR_LSTATE_IDLE) last_busy = cycle;
      end while (status[2:0] != OBR_LSTATE_IDLE && cycle - start < limit);
      done = 1'b1;
    end
  join
  if (status[2:0] != OBR_LSTATE_IDLE)
    fail($sformatf("%s did not end within %0d cycles", what, limit));
  else note($sformatf("%s ended after %0d cycles", what, cycle - start));
  if (first_ready >= 0 && first_ready + 2 < int'(last_busy))
    fail($sformatf("%s: fs_ready_o high at cycle %0d, STATUS showed the operation at cycle %0d",
                   what, first_ready, last_busy));
  @(negedge clk);
  apb.align();
endtask

task automatic chain_load(input string what);
  apb.write(REG_CMD, CMD_CHAIN_LOAD);
  check_held({what, " chain load"});
  pred.predict_chain_load();
  wait_idle_held({what, " chain load"});
endtask

task automatic program_fuses(input string what);
  apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
  reg_check(REG_STATUS, 32'h10, {what, ": STATUS.UNLOCKED"}, 32'h10);
  apb.write(REG_CMD, CMD_PROGRAM);
  check_held({what, " program"});
  pred.predict_program();
  wait_idle_held({what, " program"}, 400_000);
  reg_check(REG_STATUS, 32'h0, {what, ": STATUS.UNLOCKED after PROGRAM"}, 32'h10);
endtask

task automatic check_build();
  reg_check(REG_CAPS, {11'd0, 5'(CHAIN_DIV), 8'(NUM_SLOTS), 8'(E2E_MEMS)}, "CAPS");
  reg_check(REG_FUSE_CAPS, E2E_FUSE_WORDS, "FUSE_CAPS");
  reg_check(REG_CHAIN_LEN, CHAIN_LEN, "CHAIN_LEN");
endtask

task automatic finish_test();
  errors += apb.errors;
  if (u_fuse.errors != 0) begin
    $display("fuse model timing errors: %0d", u_fuse.errors);
    errors++;
  end
  if (errors == 0) begin
    $display("TEST PASSED");
  end else begin
    $display("TEST FAILED: %0d errors", errors);
  end
  $finish;
endtask

// Stuck-at-1 cells of one bit in rows 0, 25, 50 and 63
function automatic void add_column(int unsigned mem, int unsigned bitpos);
  int unsigned words[4] = '{0, 100, 200, 255};
  foreach (words[i]) pred.add_stuck(mem, REGION_MAIN, 0, words[i], bitpos, 1'b1);
endfunction

// Faults of the flow: rows, IOs, both, unrepairable, and a faulty spare of each kind
function automatic void plant_flow_faults();
  pred.clear_stuck();
  pred.add_stuck(0, REGION_MAIN, 0, 40, 3, 1'b1);
  pred.add_stuck(0, REGION_MAIN, 0, 41, 17, 1'b0);
  pred.add_stuck(0, REGION_MAIN, 0, 201, 30, 1'b1);
  pred.add_stuck_column(1, 5, 128, 1'b1);
  pred.add_stuck(1, REGION_MAIN, 0, 10, 9, 1'b0);
  pred.add_stuck(1, REGION_MAIN, 0, 100, 9, 1'b0);
  pred.add_stuck_column(2, 2, 512, 1'b0);
  pred.add_stuck(2, REGION_MAIN, 0, 30, 6, 1'b1);
  pred.add_stuck(2, REGION_MAIN, 0, 330, 0, 1'b1);
  pred.add_stuck(2, REGION_MAIN, 0, 330, 7, 1'b0);
  pred.add_stuck(3, REGION_MAIN, 0, 20, 40, 1'b1);
  pred.add_stuck(3, REGION_ROW, 0, 0, 11, 1'b1);
  pred.add_stuck(4, REGION_MAIN, 0, 3, 1, 1'b1);
  pred.add_stuck(4, REGION_MAIN, 0, 77, 7, 1'b0);
  pred.add_stuck(4, REGION_MAIN, 0, 150, 13, 1'b1);
  pred.add_stuck(6, REGION_MAIN, 0, 33, 0, 1'b1);
  pred.add_stuck(6, REGION_MAIN, 0, 33, 143, 1'b0);
  add_column(7, 4);
  pred.add_stuck(7, REGION_IO, 0, 1, 0, 1'b0);
  pred.add_stuck(7, REGION_IO, 0, 100, 0, 1'b1);
  pred.add_stuck(7, REGION_IO, 0, 201, 0, 1'b0);
endfunction

task automatic test_flow();
  int unsigned fails[E2E_MEMS];
  bit [E2E_MEMS-1:0] all = '1;
  pred.predict_init(NUM_SLOTS);
  plant_flow_faults();
  cold_boot();
  check_build();
  check_fuses("after the first boot");
  check_table("after the first boot");
  check_counters("after the first boot");
  clear_status();
  apb.write(REG_IRQ_ENABLE, 32'h2);

  // Analysis
  bist(all, "analysis", fails);
  expect_fails(fails, all, 8'b1101_1111, "analysis");
  check_table("after the analysis");
  check_counters("after the analysis");
  if (irq !== 1'b1) fail("irq_o low after an unrepairable analysis");
  if (pred.exp_row[4].state != OBR_STATE_UNREPAIRABLE) fail("memory 4 not predicted unrepairable");

  // First load and retest, the faulty spares show up
  chain_load("first");
  check_table("after the first chain load");
  bist(all, "first retest", fails);
  expect_fails(fails, all, 8'b1001_1000, "first retest");
  check_table("after the first retest");

  // Second load and retest
  chain_load("second");
  bist(all, "second retest", fails);
  expect_fails(fails, all, 8'b0001_0000, "second retest");
  check_table("after the second retest");
  check_counters("after the second retest");
  apb.write(REG_IRQ_STATUS, 32'h2);
  pred.exp_irq[OBR_IRQ_UNREPAIRABLE] = 1'b0;
  repeat (2) @(negedge clk);
  if (irq !== 1'b0) fail("irq_o high after UNREPAIRABLE was cleared");

  // Program the fuses
  program_fuses("flow");
  note($sformatf("%0d fuse records predicted, %0d pulses given", pred.exp_records, u_fuse.pulses));
  check_fuses("after PROGRAM");
  check_table("after PROGRAM");
  check_counters("after PROGRAM");

  // Block reset, the segments keep their repair
  block_reset();
  check_table("after the block reset");
  check_counters("after the block reset");
  check_fuses("after the block reset");
  bist(all, "retest after the block reset", fails);
  expect_fails(fails, all, 8'b0001_0000, "retest after the block reset");
  check_table("after the retest after the block reset");

  // Cold boot, the repair comes from the fuses
  cold_boot();
  check_table("after the cold boot");
  check_counters("after the cold boot");
  check_fuses("after the cold boot");
  bist(all, "retest after the cold boot", fails);
  expect_fails(fails, all, 8'b0001_0000, "retest after the cold boot");
  check_table("after the retest after the cold boot");
  check_counters("at the end");
endtask

// Analyze, program, reset and program again with no new fuse word
task automatic test_rdr1();
  int unsigned fails[E2E_MEMS];
  bit [E2E_MEMS-1:0] memories = 8'b1000_0101;
  int unsigned pulses;
  pred.predict_init(NUM_SLOTS);
  plant_flow_faults();
  pred.clear_stuck();
  pred.add_stuck(0, REGION_MAIN, 0, 40, 3, 1'b1);
  pred.add_stuck(0, REGION_MAIN, 0, 201, 30, 1'b1);
  pred.add_stuck_column(2, 2, 512, 1'b0);
  pred.add_stuck(2, REGION_MAIN, 0, 30, 6, 1'b1);
  add_column(7, 4);
  cold_boot();
  clear_status();

  // Analysis, then a program that finds nothing loaded
  bist(memories, "analysis", fails);
  expect_fails(fails, memories, memories, "analysis");
  check_table("after the analysis");
  program_fuses("before the load");
  if (u_fuse.pulses != 0) fail($sformatf("%0d pulses before any spare was loaded", u_fuse.pulses));
  check_fuses("after PROGRAM before the load");

  // Load, retest and program
  chain_load("first");
  bist(memories, "retest", fails);
  expect_fails(fails, memories, '0, "retest");
  program_fuses("first");
  check_fuses("after the first PROGRAM");
  check_table("after the first PROGRAM");
  check_counters("after the first PROGRAM");

  // Block reset, retest and program again
  block_reset();
  check_table("after the block reset");
  bist(memories, "retest after the block reset", fails);
  expect_fails(fails, memories, '0, "retest after the block reset");
  pulses = u_fuse.pulses;
  program_fuses("second");
  if (u_fuse.pulses != pulses)
    fail($sformatf("second PROGRAM gave %0d pulses, none expected", u_fuse.pulses - pulses));
  check_fuses("after the second PROGRAM");
  check_table("after the second PROGRAM");
  check_counters("after the second PROGRAM");

  // PROGRAM refused while the chip denies programming
  pgm_allow = 1'b0;
  apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
  apb.write(REG_CMD, CMD_PROGRAM);
  pred.exp_err[11] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  reg_check(REG_STATUS, 32'h0000_0001, "STATUS after a denied PROGRAM", 32'h0000_0017);
  check_counters("after a denied PROGRAM");
  pgm_allow = 1'b1;
endtask

// Block reset in the middle of a program pulse
task automatic test_abort();
  int unsigned fails[E2E_MEMS];
  bit [E2E_MEMS-1:0] memories = 8'b0000_0001;
  int unsigned start;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  pred.add_stuck(0, REGION_MAIN, 0, 40, 3, 1'b1);
  cold_boot();
  clear_status();
  bist(memories, "analysis", fails);
  chain_load("abort");

  // Start a PROGRAM and reset the block under its third pulse
  apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
  apb.write(REG_CMD, CMD_PROGRAM);
  start = cycle;
  while (!(u_fuse.pulses >= 2 && fuse_pgm === 1'b1) && cycle - start < 20_000) @(negedge clk);
  if (fuse_pgm !== 1'b1) fail("no program pulse to abort");
  repeat (10) @(negedge clk);
  note($sformatf("block reset under a pulse, %0d pulses done", u_fuse.pulses));
  @(negedge clk);
  hold_reset(2);
  if (fuse_pgm !== 1'b0 || fuse_supply !== 1'b0) fail("pulse not ended by the block reset");
  if (u_fuse.aborted == 0) fail("fuse model saw no aborted pulse");
  for (int w = 0; w < fuse_words; w++) pred.exp_fuse[w] = u_fuse.peek(w);
  if (pred.exp_fuse[0][31:30] != 2'b00) fail("aborted word has a commit bit");
  rst_n = 1'b1;
  pred.predict_boot();
  wait_boot("reset under a pulse");
  note($sformatf("aborted word 0 holds 0x%08h", pred.exp_fuse[0]));
  check_fuses("after the aborted PROGRAM");
  check_table("after the aborted PROGRAM");
  check_counters("after the aborted PROGRAM");

  // Program again into the next word, then boot cold from it
  program_fuses("after the abort");
  check_fuses("after the second PROGRAM");
  check_counters("after the second PROGRAM");
  cold_boot();
  check_table("after the cold boot");
  check_fuses("after the cold boot");
  bist(memories, "retest after the cold boot", fails);
  expect_fails(fails, memories, '0, "retest after the cold boot");
endtask

// Two analyses of one memory before a chain load
task automatic test_rdr3();
  int unsigned fails[E2E_MEMS];
  bit [E2E_MEMS-1:0] memories = 8'b0000_0010;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  pred.add_stuck(1, REGION_MAIN, 0, 10, 2, 1'b1);
  pred.add_stuck(1, REGION_MAIN, 0, 10, 6, 1'b1);
  pred.add_stuck(1, REGION_MAIN, 0, 11, 11, 1'b0);
  cold_boot();
  clear_status();
  bist(memories, "first analysis", fails);
  expect_fails(fails, memories, memories, "first analysis");
  check_table("after the first analysis");
  bist(memories, "second analysis", fails);
  expect_fails(fails, memories, memories, "second analysis");
  check_table("after the second analysis");
  check_counters("after the second analysis");
  if (pred.exp_row[1].state != OBR_STATE_PENDING || pred.exp_row[1].io[0].en || pred.exp_row[1].io[1].en)
    fail($sformatf("prediction of memory 1 is %s", pred.row_text(pred.exp_row[1])));
  chain_load("rdr3");
  bist(memories, "retest", fails);
  expect_fails(fails, memories, '0, "retest");
  check_table("after the retest");
  check_counters("after the retest");
endtask

// Random mask within a memory's width
function automatic mask_t random_mask(int unsigned mem, int unsigned bits);
  mask_t mask = '0;
  for (int i = 0; i < bits; i++) mask[$urandom_range(E2E_GEOM[mem].width-1)] = 1'b1;
  return mask;
endfunction

// One short analysis in program order
function automatic void short_analysis(int unsigned mem, int unsigned records, int unsigned gap);
  u_engine.send(OBR_REC_BEGIN, mem, 0, '0, gap);
  for (int r = 0; r < records; r++) begin
    u_engine.send(OBR_REC_FAIL, mem, $urandom_range(E2E_GEOM[mem].depth - 1), random_mask(mem, 1),
                  gap);
  end
  u_engine.send(OBR_REC_END, mem, 0, '0, gap);
endfunction

// Wait for the closing slots to write their results, then compare
task automatic stream_checks(input string where);
  consume();
  wait_slots(pred.slots.size());
  check_table(where);
  check_counters(where);
endtask

task automatic test_stream();
  int unsigned busy_mems = 4;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  cold_boot();
  clear_status();

  // END then BEGIN of the same memory in the next cycle
  note("END then BEGIN of one memory back to back");
  u_engine.send(OBR_REC_BEGIN, 0);
  u_engine.send(OBR_REC_FAIL, 0, 4, mask_t'(1) << 1);
  u_engine.send(OBR_REC_END, 0);
  u_engine.send(OBR_REC_BEGIN, 0);
  u_engine.send(OBR_REC_FAIL, 0, 100, mask_t'(1) << 2);
  u_engine.send(OBR_REC_END, 0);
  u_engine.send(OBR_REC_BEGIN, 0);
  u_engine.send(OBR_REC_FAIL, 0, 5, mask_t'(1) << 9);
  u_engine.send(OBR_REC_END, 0);
  u_engine.drain();
  stream_checks("END then BEGIN of one memory");

  // END then BEGIN of another memory in the next cycle
  note("END then BEGIN of another memory back to back");
  for (int k = 1; k < 4; k++) begin
    u_engine.send(OBR_REC_BEGIN, k);
    u_engine.send(OBR_REC_FAIL, k, k * 9, mask_t'(1) << k);
    u_engine.send(OBR_REC_END, k);
  end
  u_engine.drain();
  stream_checks("END then BEGIN of another memory");

  // BEGIN and END meeting table-window reads
  note("BEGIN and END meeting table-window reads");
  for (int round = 0; round < 30; round++) begin
    short_analysis(round % busy_mems, $urandom_range(2), $urandom_range(2));
  end
  fork
    u_engine.drain();
    begin
      for (int i = 0; i < 60; i++) begin
        logic [31:0] data;
        int unsigned mem = busy_mems + $urandom_range(E2E_MEMS - busy_mems - 1);
        int unsigned offset = 4 * $urandom_range(4);
        window_read(mem, offset, data);
        if (data !== pred.window_word(mem, offset))
          fail($sformatf(
               "window of memory %0d offset %0d reads 0x%08h during the stream, %s",
               mem,
               offset,
               data,
               $sformatf(
                   "0x%08h expected", pred.window_word(mem, offset)
               )
               ));
        window_read(i % busy_mems, offset, data);
      end
    end
  join
  stream_checks("BEGIN and END meeting window reads");

  // Records dropped by the rules, in one burst that must not stall
  note("stream errors");
  u_engine.send(OBR_REC_BEGIN, 7, 0, '0, 3);
  u_engine.send(OBR_REC_BEGIN, 5);
  u_engine.send(OBR_REC_FAIL, 5, 3, mask_t'(1) << 0);
  u_engine.drain();
  u_engine.clear_stats();
  u_engine.send(OBR_REC_BEGIN, 5, 0, '0, 3);
  u_engine.send(OBR_REC_FAIL, 6, 1, mask_t'(1));
  u_engine.send(OBR_REC_END, 6);
  u_engine.send(OBR_REC_BAD, 0);
  u_engine.send(OBR_REC_BAD, 7);
  u_engine.send(OBR_REC_BEGIN, 8);
  u_engine.send(OBR_REC_BEGIN, 127);
  u_engine.send(OBR_REC_FAIL, 9, 0, mask_t'(1));
  u_engine.send(OBR_REC_END, 100);
  u_engine.send(OBR_REC_FAIL, 7, 256, mask_t'(1));
  u_engine.send(OBR_REC_FAIL, 7, 16383, mask_t'(1));
  u_engine.send(OBR_REC_FAIL, 7, 5, mask_t'(1) << 12);
  u_engine.send(OBR_REC_FAIL, 7, 5, mask_t'(1) << 143);
  u_engine.send(OBR_REC_FAIL, 6, 0, mask_t'(1) << 40);
  u_engine.drain();
  if (u_engine.stall_cycles != 0)
    fail($sformatf(
         "%0d stall cycles in a burst of %0d dropped records",
         u_engine.stall_cycles,
         u_engine.taken_count
         ));
  else note($sformatf("%0d dropped records taken without a stall", u_engine.taken_count));
  u_engine.send(OBR_REC_FAIL, 5, 9, mask_t'(1) << 1);
  u_engine.send(OBR_REC_END, 5);
  u_engine.send(OBR_REC_END, 7);
  u_engine.drain();
  stream_checks("stream errors");

  // BEGIN and END of several memories back to back, at most one stall each
  note("BEGIN and END of several memories back to back");
  u_engine.clear_stats();
  u_engine.send(OBR_REC_BEGIN, 0, 0, '0, 3);
  for (int k = 1; k < NUM_SLOTS && k < 8; k++) u_engine.send(OBR_REC_BEGIN, k);
  u_engine.drain();
  if (u_engine.stall_cycles > u_engine.taken_count)
    fail($sformatf(
         "%0d stall cycles for %0d BEGIN records", u_engine.stall_cycles, u_engine.taken_count));
  note($sformatf(
       "%0d BEGIN records back to back with %0d stall cycles",
       u_engine.taken_count,
       u_engine.stall_cycles
       ));
  reg_check(REG_STATUS, (NUM_SLOTS < 8 ? NUM_SLOTS : 8) << 8, "STATUS.SLOTS with open slots",
            32'h1F00);
  apb.write(REG_CMD, CMD_CHAIN_LOAD);
  pred.exp_err[9] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  u_engine.clear_stats();
  for (int k = 0; k < NUM_SLOTS && k < 8; k++) u_engine.send(OBR_REC_END, k, 0, '0, k == 0 ? 3 : 0);
  u_engine.drain();
  if (u_engine.stall_cycles > u_engine.taken_count)
    fail($sformatf(
         "%0d stall cycles for %0d END records", u_engine.stall_cycles, u_engine.taken_count));
  note($sformatf(
       "%0d END records back to back with %0d stall cycles",
       u_engine.taken_count,
       u_engine.stall_cycles
       ));
  repeat (20) @(negedge clk);
  apb.align();
  reg_check(REG_STATUS, 0, "STATUS.SLOTS after the END records", 32'h1F00);
  stream_checks("several memories back to back");

  // CLEAR frees the slots without a result
  note("CLEAR with an open slot");
  u_engine.send(OBR_REC_BEGIN, 2);
  u_engine.send(OBR_REC_FAIL, 2, 7, mask_t'(1) << 3);
  u_engine.drain();
  consume();
  apb.write(REG_CMD, 32'h4);
  pred.slots.delete();
  repeat (20) @(negedge clk);
  apb.align();
  reg_check(REG_STATUS, 0, "STATUS.SLOTS after CLEAR", 32'h1F00);
  u_engine.send(OBR_REC_END, 2);
  u_engine.drain();
  apb.write(REG_CMD, CMD_PROGRAM);
  pred.exp_err[10] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  stream_checks("CLEAR and a locked PROGRAM");

  // Slot overflow
  if (NUM_SLOTS < E2E_MEMS) begin
    note($sformatf("slot overflow with %0d slots", NUM_SLOTS));
    for (int k = 0; k <= NUM_SLOTS; k++) u_engine.send(OBR_REC_BEGIN, k);
    u_engine.send(OBR_REC_FAIL, NUM_SLOTS, 1, mask_t'(1));
    u_engine.send(OBR_REC_END, NUM_SLOTS);
    for (int k = 0; k < NUM_SLOTS; k++) u_engine.send(OBR_REC_END, k);
    u_engine.send(OBR_REC_BEGIN, NUM_SLOTS);
    u_engine.send(OBR_REC_END, NUM_SLOTS);
    u_engine.drain();
    stream_checks("slot overflow");
  end

  // Random records and gaps
  note("random records with random gaps");
  for (int r = 0; r < 400; r++) begin
    int unsigned pick = $urandom_range(99);
    int unsigned mem = $urandom_range(
        99
    ) < 5 ? 8 + $urandom_range(
        119
    ) : $urandom_range(
        E2E_MEMS - 1
    );
    int unsigned check_mem = mem < E2E_MEMS ? mem : 0;
    int unsigned addr = $urandom_range(
        99
    ) < 3 ? E2E_GEOM[check_mem].depth : $urandom_range(
        E2E_GEOM[check_mem].depth - 1
    );
    mask_t mask = $urandom_range(
        99
    ) < 3 ? mask_t'(1) << E2E_GEOM[check_mem].width % E2E_W : random_mask(
        check_mem, $urandom_range(2)
    );
    bit [1:0] kind = pick < 20 ? OBR_REC_BEGIN : pick < 80 ? OBR_REC_FAIL : pick < 98 ?
        OBR_REC_END : OBR_REC_BAD;
    u_engine.send(kind, mem, addr, mask, $urandom_range(99) < 50 ? 0 : $urandom_range(3));
  end
  for (int k = 0; k < mem_count; k++) u_engine.send(OBR_REC_END, k);
  u_engine.drain();
  stream_checks("random records");
endtask

// Back-to-back FAIL records at one per cycle
task automatic test_rate();
  int unsigned second = NUM_SLOTS > 1 ? 1 : 0;
  real rate;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  cold_boot();
  clear_status();
  u_engine.send(OBR_REC_BEGIN, 0);
  if (second != 0) u_engine.send(OBR_REC_BEGIN, second);
  u_engine.drain();
  u_engine.clear_stats();
  for (int r = 0; r < 1000; r++) begin
    int unsigned mem = r % 2 == 0 ? 0 : second;
    u_engine.send(OBR_REC_FAIL, mem, $urandom_range(E2E_GEOM[mem].depth - 1), random_mask(
                  mem, 1 + $urandom_range(3)), r == 0 ? 4 : 0);
  end
  u_engine.drain();
  rate = real'(u_engine.fail_taken) / real'(u_engine.fail_valid_cycles);
  note($sformatf(
       "FAIL records taken %0d in %0d cycles with valid high, rate %0.4f",
       u_engine.fail_taken,
       u_engine.fail_valid_cycles,
       rate
       ));
  if (u_engine.fail_taken != 1000 || u_engine.fail_valid_cycles != 1000)
    fail($sformatf("rate %0.4f below 1.0 for a pure FAIL stream", rate));
  u_engine.send(OBR_REC_END, 0);
  if (second != 0) u_engine.send(OBR_REC_END, second);
  u_engine.drain();
  stream_checks("rate");
endtask

// Write CMD and return the mark of its write cycle
task automatic cmd_write(input logic [31:0] data, output cmd_mark_t mark);
  int unsigned marks = cmd_marks.size();
  apb.write(REG_CMD, data);
  if (cmd_marks.size() == marks) begin
    fail($sformatf("CMD write 0x%0h not seen on the bus", data));
    mark = '{data: data, taken: 0, record_in_cycle: 1'b0, kind: 2'd0, at_cycle: cycle};
  end else begin
    mark = cmd_marks[$];
  end
endtask

// Check fs_ready_o low in every cycle for a while
task automatic expect_stream_held(input string what, input int unsigned cycles);
  int unsigned high = 0;
  repeat (cycles) begin
    @(negedge clk);
    #(HALF_PERIOD - 1);
    if (fs_ready !== 1'b0) high++;
  end
  @(negedge clk);
  apb.align();
  if (high != 0) fail($sformatf("%s: fs_ready_o high in %0d of %0d cycles", what, high, cycles));
endtask

// Commands against the stream and against a running operation
task automatic test_cmd();
  int unsigned fails[E2E_MEMS];
  cmd_mark_t mark;
  logic [31:0] commands[3] = '{CMD_CHAIN_LOAD, CMD_PROGRAM, CMD_PROGRAM};
  string names[3] = '{"CHAIN_LOAD", "locked PROGRAM", "unlocked PROGRAM"};
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  pred.add_stuck(0, REGION_MAIN, 0, 40, 3, 1'b1);
  pred.add_stuck(3, REGION_MAIN, 0, 9, 70, 1'b0);
  cold_boot();
  clear_status();

  // Refuse a command whose write cycle takes a dropped record
  foreach (commands[c]) begin
    note($sformatf("%s written in a cycle that takes a dropped record", names[c]));
    for (int r = 0; r < 24; r++) u_engine.send(OBR_REC_BAD, r % E2E_MEMS);
    fork
      u_engine.drain();
      begin
        repeat (6) @(negedge clk);
        apb.align();
        if (c == 2) apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
        cmd_write(commands[c], mark);
      end
    join
    consume();
    if (!mark.record_in_cycle) begin
      fail($sformatf("%s: the stream took no record in the cycle of the write", names[c]));
    end else begin
      pred.exp_err[9] = 1'b1;
      pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
    end
    reg_check(REG_STATUS, 32'h0000_0009, {names[c], " with a record: STATUS"}, 32'h0000_001F);
    stream_checks({names[c], " with a record"});
  end

  // Analysis, then a chain load that meets records and further commands
  bist(8'b0000_1001, "analysis", fails);
  expect_fails(fails, 8'b0000_1001, 8'b0000_1001, "analysis");
  check_table("after the analysis");
  clear_status();
  note("commands and records during a chain load");
  cmd_write(CMD_CHAIN_LOAD, mark);
  pred.predict_chain_load();
  u_engine.send(OBR_REC_FAIL, 1, 3, mask_t'(1));
  u_engine.send(OBR_REC_BAD, 2);
  cmd_write(CMD_CHAIN_LOAD, mark);
  apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
  cmd_write(CMD_PROGRAM, mark);
  cmd_write(32'h4, mark);
  pred.exp_err[8] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  reg_check(REG_STATUS, {27'd0, 1'b0, 1'b1, OBR_LSTATE_CHAIN_LOAD},
            "STATUS while the chain load runs", 32'h0000_001F);
  if (u_engine.taken_log.size() != 0)
    fail($sformatf("%0d records taken while the chain load runs", u_engine.taken_log.size()));
  wait_idle_held("chain load with commands");
  u_engine.drain();
  consume();
  stream_checks("after the chain load with commands");

  // PROGRAM with a chain load and CLEAR written while it runs
  note("commands and records during a program");
  clear_status();
  apb.write(REG_UNLOCK, OBR_UNLOCK_KEY);
  cmd_write(CMD_PROGRAM, mark);
  pred.predict_program();
  u_engine.send(OBR_REC_BEGIN, 5);
  cmd_write(CMD_CHAIN_LOAD, mark);
  cmd_write(32'h4, mark);
  pred.exp_err[8] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  expect_stream_held("program", 40);
  reg_check(REG_STATUS, {27'd0, 1'b0, 1'b1, OBR_LSTATE_PROGRAM}, "STATUS while the program runs",
            32'h0000_001F);
  wait_idle_held("program with commands", 400_000);
  u_engine.send(OBR_REC_END, 5);
  u_engine.drain();
  check_fuses("after the program with commands");
  stream_checks("after the program with commands");

  // CLEAR with nothing open changes nothing
  note("CLEAR with no slot open");
  cmd_write(32'h4, mark);
  repeat (4) @(negedge clk);
  apb.align();
  stream_checks("after an idle CLEAR");
endtask

// Interrupt output against IRQ_STATUS and IRQ_ENABLE
task automatic irq_expect(input bit expected, input string what);
  int unsigned wrong = 0;
  @(negedge clk);
  repeat (4) begin
    if (irq !== expected) wrong++;
    @(negedge clk);
  end
  apb.align();
  if (wrong != 0) fail($sformatf("%s: irq_o not %0d in %0d of 4 cycles", what, expected, wrong));
endtask

task automatic test_irq();
  int unsigned fails[E2E_MEMS];
  cmd_mark_t mark;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  pred.add_stuck(4, REGION_MAIN, 0, 3, 1, 1'b1);
  pred.add_stuck(4, REGION_MAIN, 0, 77, 7, 1'b0);
  pred.add_stuck(4, REGION_MAIN, 0, 150, 13, 1'b1);
  cold_boot();
  clear_status();
  irq_expect(1'b0, "after the boot, status clear");
  apb.write(REG_IRQ_ENABLE, 32'h3F);
  irq_expect(1'b0, "every cause enabled, none set");

  // STREAM, masked and then enabled
  apb.write(REG_IRQ_ENABLE, 32'h0);
  u_engine.send(OBR_REC_BAD, 1);
  u_engine.drain();
  consume();
  irq_expect(1'b0, "STREAM set, no cause enabled");
  reg_check(REG_IRQ_STATUS, 32'(pred.exp_irq), "IRQ_STATUS after a dropped record");
  apb.write(REG_IRQ_ENABLE, 32'h10);
  irq_expect(1'b1, "STREAM set and enabled");
  apb.write(REG_IRQ_ENABLE, 32'h2F);
  irq_expect(1'b0, "STREAM set, the other causes enabled");
  apb.write(REG_IRQ_ENABLE, 32'h10);
  irq_expect(1'b1, "STREAM enabled again");
  apb.write(REG_IRQ_STATUS, 32'h10);
  pred.exp_irq[OBR_IRQ_STREAM] = 1'b0;
  irq_expect(1'b0, "STREAM cleared");

  // UNREPAIRABLE from an analysis
  apb.write(REG_IRQ_ENABLE, 32'h2);
  bist(8'b0001_0000, "unrepairable analysis", fails);
  if (pred.exp_row[4].state != OBR_STATE_UNREPAIRABLE) fail("memory 4 not predicted unrepairable");
  irq_expect(1'b1, "UNREPAIRABLE set and enabled");
  check_counters("after the unrepairable analysis");
  apb.write(REG_IRQ_STATUS, 32'h2);
  pred.exp_irq[OBR_IRQ_UNREPAIRABLE] = 1'b0;
  irq_expect(1'b0, "UNREPAIRABLE cleared");

  // STREAM with only UNREPAIRABLE enabled
  u_engine.send(OBR_REC_END, 6);
  u_engine.drain();
  consume();
  irq_expect(1'b0, "STREAM set, UNREPAIRABLE enabled");

  // COMMAND from a refused command, DONE from a chain load
  apb.write(REG_IRQ_ENABLE, 32'h20);
  cmd_write(32'h3, mark);
  pred.exp_err[12] = 1'b1;
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b1;
  irq_expect(1'b1, "COMMAND set and enabled");
  apb.write(REG_IRQ_STATUS, 32'h20);
  pred.exp_irq[OBR_IRQ_COMMAND] = 1'b0;
  irq_expect(1'b0, "COMMAND cleared");
  apb.write(REG_IRQ_ENABLE, 32'h1);
  chain_load("irq");
  irq_expect(1'b1, "DONE set and enabled");
  check_counters("after the chain load");
  clear_status();
  irq_expect(1'b0, "every cause cleared");
  check_table("at the end");
endtask

// Add a memory at random that is not yet in the list, and return it
function automatic int unsigned add_memory(ref int unsigned mems[$]);
  int unsigned mem;
  bit used;
  do begin
    mem  = $urandom_range(E2E_MEMS - 1);
    used = 1'b0;
    foreach (mems[i]) if (mems[i] == mem) used = 1'b1;
  end while (used);
  mems.push_back(mem);
  return mem;
endfunction

// Records of a few memories, each in order, merged at random
function automatic void random_merge(int unsigned count);
  record_t lists[$][$];
  int unsigned mems[$];
  for (int n = 0; n < count; n++) begin
    record_t list[$];
    int unsigned mem = add_memory(mems);
    list.push_back(u_engine.make_record(OBR_REC_BEGIN, mem));
    repeat ($urandom_range(4)) begin
      list.push_back(u_engine.make_record(
                     OBR_REC_FAIL, mem, $urandom_range(E2E_GEOM[mem].depth - 1), random_mask(
                     mem, $urandom_range(2))));
    end
    list.push_back(u_engine.make_record(OBR_REC_END, mem));
    lists.push_back(list);
  end

  // Delay one BEGIN by a few cycles, so that a CLEAR written early can meet it
  lists[0][0].gap = $urandom_range(5);
  while (lists.size() != 0) begin
    int unsigned pick = $urandom_range(lists.size() - 1);
    u_engine.direct_queue.push_back(lists[pick].pop_front());
    if (lists[pick].size() == 0) lists.delete(pick);
  end
endfunction

// CLEAR written at random points of a stream of interleaved analyses
task automatic test_clear();
  cmd_mark_t mark;
  int unsigned met[4] = '{0, 0, 0, 0};
  int unsigned rounds = 60;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  cold_boot();
  clear_status();
  for (int round = 0; round < rounds; round++) begin
    random_merge(NUM_SLOTS > 1 ? 1 + $urandom_range(2) : 1);
    fork
      u_engine.drain();
      begin
        repeat ($urandom_range(14)) @(negedge clk);
        apb.align();
        cmd_write(32'h4, mark);
      end
    join
    if (mark.record_in_cycle) met[mark.kind]++;
    stream_checks($sformatf("CLEAR round %0d", round));
    if (round % 10 == 9) clear_status();
  end
  note($sformatf("CLEAR met BEGIN %0d, FAIL %0d, END %0d times in %0d rounds", met[0], met[1],
                 met[2], rounds));
  if (met[0] == 0 || met[1] == 0 || met[2] == 0)
    fail("CLEAR did not meet each kind of record in its write cycle");
  for (int k = 0; k < mem_count; k++) u_engine.send(OBR_REC_END, k);
  u_engine.drain();
  stream_checks("after the last CLEAR");
endtask

// Window words of two rows differ
function automatic bit rows_differ(obr_row_t first, obr_row_t second);
  for (int offset = 0; offset <= 16; offset += 4) begin
    if (pred.row_word(first, offset) != pred.row_word(second, offset)) return 1'b1;
  end
  return 1'b0;
endfunction

// Pick none or one FAIL record for a retest, so that its result differs from the row it
// starts from. Returns 0 when no such record was found, with no record picked.
function automatic bit pick_retest(input int unsigned mem, input obr_row_t row,
                                   ref int unsigned addrs[$], ref mask_t masks[$],
                                   output obr_row_t result);
  bit unrepairable;
  bit none_first = $urandom_range(1) == 0;
  for (int attempt = 0; attempt < 10; attempt++) begin
    addrs.delete();
    masks.delete();
    if (attempt != 9 && !(attempt == 0 && none_first)) begin
      addrs.push_back($urandom_range(E2E_GEOM[mem].depth - 1));
      masks.push_back(random_mask(mem, 1));
    end
    result = pred.analyze(mem, row, addrs, masks, unrepairable);
    if (rows_differ(result, row)) return 1'b1;
  end
  return 1'b0;
endfunction

// Row of each memory before its last retest, for the report of a stale read
obr_row_t    retest_start[E2E_MEMS];
int unsigned retests_sent = 0;
int unsigned retests_quiet = 0;
int unsigned retests_changed = 0;

// Queue one round: for each memory an analysis and one or two retests, each END and the
// BEGIN after it kept back to back, merged at random. Returns the number of records.
function automatic int unsigned retest_round(input int unsigned mems[$]);
  record_t lists[$][$];
  bit joined[$][$];
  int unsigned total = 0;
  foreach (mems[n]) begin
    int unsigned mem = mems[n];
    obr_row_t row = pred.exp_row[mem];
    record_t list[$];
    bit join_next[$];
    int unsigned addrs[$];
    mask_t masks[$];
    bit unrepairable;

    // Queue the first analysis
    list.push_back(u_engine.make_record(OBR_REC_BEGIN, mem, 0, '0,
                                        $urandom_range(1) == 0 ? 0 : $urandom_range(3)));
    join_next.push_back(1'b0);
    repeat ($urandom_range(2)) begin
      addrs.push_back($urandom_range(E2E_GEOM[mem].depth - 1));
      masks.push_back(random_mask(mem, 1 + $urandom_range(1)));
      list.push_back(u_engine.make_record(OBR_REC_FAIL, mem, addrs[$], masks[$],
                                          $urandom_range(3) == 0 ? 1 : 0));
      join_next.push_back(1'b0);
    end
    row = pred.analyze(mem, row, addrs, masks, unrepairable);

    // Queue the retests, each END and the BEGIN after it back to back
    repeat (1 + $urandom_range(1)) begin
      obr_row_t result;
      list.push_back(u_engine.make_record(OBR_REC_END, mem));
      join_next.push_back(1'b1);
      list.push_back(u_engine.make_record(OBR_REC_BEGIN, mem));
      join_next.push_back(1'b0);
      if (pick_retest(mem, row, addrs, masks, result)) retests_changed++;
      if (addrs.size() == 0) retests_quiet++;
      foreach (addrs[i]) begin
        list.push_back(u_engine.make_record(OBR_REC_FAIL, mem, addrs[i], masks[i]));
        join_next.push_back(1'b0);
      end
      retests_sent++;
      retest_start[mem] = row;
      row = result;
    end
    list.push_back(u_engine.make_record(OBR_REC_END, mem));
    join_next.push_back(1'b0);
    total += list.size();
    lists.push_back(list);
    joined.push_back(join_next);
  end

  // Merge the memories, keeping each END with the BEGIN after it
  while (lists.size() != 0) begin
    int unsigned pick = $urandom_range(lists.size() - 1);
    bit more;
    do begin
      more = joined[pick][0];
      u_engine.direct_queue.push_back(lists[pick].pop_front());
      void'(joined[pick].pop_front());
    end while (more);
    if (lists[pick].size() == 0) begin
      lists.delete(pick);
      joined.delete(pick);
    end
  end
  return total;
endfunction

// Poll STATUS back to back, from a few records before the end of the stream plus a delay,
// until a read that started after the last record was taken shows SLOTS 0. Returns the
// cycles from the last take to the start of that read.
task automatic poll_slots(input int unsigned total, input int unsigned lead,
                          input int unsigned delay, output int unsigned offset,
                          output int unsigned polls);
  logic [31:0] status;
  @(negedge clk);
  while (u_engine.taken_count + lead < total) @(negedge clk);
  repeat (delay) @(negedge clk);
  apb.align();
  polls = 0;
  offset = 0;
  forever begin
    bit after_last = u_engine.taken_count == total;
    time start = $time;
    reg_read(REG_STATUS, status);
    polls++;
    if (status[12:8] > NUM_SLOTS)
      fail($sformatf("STATUS.SLOTS reads %0d, above NUM_SLOTS", status[12:8]));
    if (after_last && status[12:8] == 0) begin
      offset = int'((start - u_engine.last_take) / (2 * HALF_PERIOD));
      break;
    end
    if (polls >= 200) begin
      fail($sformatf("STATUS.SLOTS reads %0d after %0d polls, 0 expected", status[12:8], polls));
      break;
    end
  end
endtask

// Retests of a memory right after its END, with software trusting STATUS.SLOTS
task automatic test_slots();
  int unsigned rounds = 160;
  int unsigned offsets[8] = '{default: 0};
  int unsigned polls_total = 0;
  int unsigned quick_total = 0;
  int unsigned stale_reads = 0;
  int unsigned offsets_seen = 0;
  pred.predict_init(NUM_SLOTS);
  pred.clear_stuck();
  cold_boot();
  clear_status();
  for (int round = 0; round < rounds; round++) begin
    int unsigned mems[$];
    int unsigned count = NUM_SLOTS > 2 ? 1 + $urandom_range(2) : 1;
    int unsigned total;
    int unsigned offset;
    int unsigned polls;
    int unsigned lead = $urandom_range(3);
    int unsigned delay = $urandom_range(3);
    int unsigned mismatches = 0;

    // Pick the memories of the round
    repeat (count) void'(add_memory(mems));

    // Stream the round and poll STATUS.SLOTS
    u_engine.clear_stats();
    total = retest_round(mems);
    fork
      u_engine.drain();
      poll_slots(total, lead, delay, offset, polls);
    join
    consume();

    // Load the chain right after the poll in some rounds. No slot is open, so it is taken.
    if (round % 20 == 9) chain_load($sformatf("round %0d", round));
    polls_total += polls;
    quick_total += u_engine.quick_retests;
    offsets[offset < 7 ? offset : 7]++;

    // Read back the result of each memory's last END
    foreach (mems[n]) begin
      int unsigned mem = mems[n];
      for (int word = 0; word <= 16; word += 4) begin
        logic [31:0] data;
        window_read(mem, word, data);
        if (data !== pred.window_word(mem, word)) begin
          bit stale = data === pred.row_word(retest_start[mem], word);
          mismatches++;
          if (stale) stale_reads++;
          fail({
            $sformatf("round %0d: memory %0d window 0x%02h reads 0x%08h ", round, mem, word, data),
            $sformatf("after STATUS.SLOTS read 0 %0d cycles after the last record, ", offset),
            $sformatf("0x%08h expected from the last END", pred.window_word(mem, word)),
            stale ? ", the result of the END before" : ""
          });
        end
      end
    end
    if (round % 20 == 19 || mismatches != 0)
      note($sformatf(
           "round %0d: %0d memories, %0d records, SLOTS 0 after %0d polls, offset %0d",
           round,
           mems.size(),
           total,
           polls,
           offset
           ));
    if (round % 40 == 39) stream_checks($sformatf("after round %0d", round));
  end

  // Report the stimulus
  for (int i = 0; i < 8; i++) if (offsets[i] != 0) offsets_seen++;
  note($sformatf("%0d retests, %0d without FAIL, %0d changing the row, %0d BEGIN within %s",
                 retests_sent, retests_quiet, retests_changed, quick_total,
                 "three cycles of their END"));
  note($sformatf("STATUS polls %0d, cycles from the last record to the SLOTS 0 read:%s",
                 polls_total,
                 $sformatf(" 0:%0d 1:%0d 2:%0d 3:%0d 4:%0d 5:%0d 6:%0d 7+:%0d", offsets[0],
                           offsets[1], offsets[2], offsets[3], offsets[4], offsets[5],
                           offsets[6], offsets[7])));
  if (stale_reads != 0)
    note($sformatf("%0d window words held the result of the END before", stale_reads));
  if (retests_changed * 4 < retests_sent * 3)
    fail($sformatf("only %0d of %0d retests change the row", retests_changed, retests_sent));
  if (offsets_seen < 3) fail($sformatf("polling met only %0d offsets", offsets_seen));
  stream_checks("at the end");
endtask
