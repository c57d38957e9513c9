// Logic BIST probe tests

// Register helpers
function automatic logic [31:0] prb_status(bit busy, bit is_done, bit passed, int unsigned phase,
                                           int unsigned result);
  return 32'(busy) | (32'(is_done) << 1) | (32'(passed) << 2) | (32'(phase) << 4) |
      (32'(result) << 8);
endfunction

function automatic logic [31:0] prb_strobe_mask(logic [3:0] strb);
  logic [31:0] mask = '0;
  for (int unsigned b = 0; b < 4; b++) if (strb[b]) mask[8*b+:8] = 8'hFF;
  return mask;
endfunction

// Every CFG word of the build
function automatic void prb_cfg_words(ref logic [15:0] words[$]);
  words.delete();
  words.push_back(reg_at(OBL_REG_CFG));
  words.push_back(reg_at(OBL_REG_SHIFT_LEN));
  words.push_back(reg_at(OBL_REG_PATTERNS));
  words.push_back(reg_at(OBL_REG_INTERVAL));
  words.push_back(reg_at(OBL_REG_TIMING));
  words.push_back(reg_at(OBL_REG_STREAM_TIMEOUT));
  for (int unsigned w = 0; w < SEED_WORDS; w++) words.push_back(reg_at(OBL_REG_SEED, w));
  for (int unsigned w = 0; w < MASK_WORDS; w++) words.push_back(reg_at(OBL_REG_MASK, w));
  for (int unsigned j = 0; j < NUM_SIGS; j++)
    for (int unsigned w = 0; w < MISR_WORDS; w++)
      words.push_back(reg_at(OBL_REG_EXP_SIG, 4 * j + w));
endfunction

// Every mapped word of the build, the single registers first
localparam int unsigned PRB_SINGLE_WORDS = 19;

function automatic void prb_mapped_words(ref logic [15:0] words[$]);
  logic [11:0] singles[PRB_SINGLE_WORDS] = '{
      OBL_REG_ID, OBL_REG_CAPS0, OBL_REG_CAPS1, OBL_REG_CTRL, OBL_REG_STATUS, OBL_REG_CFG,
      OBL_REG_SHIFT_LEN, OBL_REG_PATTERNS, OBL_REG_INTERVAL, OBL_REG_TIMING,
      OBL_REG_STREAM_TIMEOUT, OBL_REG_IRQ_STATUS, OBL_REG_IRQ_ENABLE, OBL_REG_APPLIED,
      OBL_REG_CYCLES, OBL_REG_CHECKPOINTS, OBL_REG_SESSIONS, OBL_REG_FAILS, OBL_REG_ABORTS
  };
  words.delete();
  foreach (singles[i]) words.push_back(reg_at(singles[i]));
  for (int unsigned w = 0; w < SEED_WORDS; w++) words.push_back(reg_at(OBL_REG_SEED, w));
  for (int unsigned w = 0; w < MISR_WORDS; w++) words.push_back(reg_at(OBL_REG_FAIL_SIG, w));
  for (int unsigned w = 0; w < MASK_WORDS; w++) words.push_back(reg_at(OBL_REG_MASK, w));
  for (int unsigned j = 0; j < NUM_SIGS; j++)
    for (int unsigned w = 0; w < MISR_WORDS; w++)
      words.push_back(reg_at(OBL_REG_EXP_SIG, 4 * j + w));
endfunction

// Read with the data sampled in a given cycle. The block samples read data in the first
// access-phase cycle, one cycle before PREADY, the rule that the Osier-MBIST interface
// specification gives for its own port (Registers, APB4 transfers). The logic BIST block
// interface does not name the cycle.
task automatic prb_check_at(logic [15:0] addr, longint at, logic [31:0] expected, string what);
  /* verilator no_inline_task */
  logic [31:0] data;
  checks++;
  if (cycle > at - 1) begin
    error($sformatf("%0s: read asked for cycle %0d, already at %0d", what, at, cycle));
    return;
  end
  wait_cycle(at - 1);
  host.read(addr, data);
  if (data !== expected)
    error($sformatf("%0s: 0x%03h reads %08h sampled in cycle %0d, %08h expected", what, addr, data,
                    at, expected));
endtask

// Start a pseudo-random session by start_i and return the cycle in which done_o will rise
task automatic prb_start_done_at(output longint done_at);
  /* verilator no_inline_task */
  start_by_pin();
  while (mon_grants == grants_at_start) @(negedge clk);
  @(negedge clk);
  host.align();
  done_at = mon_c0 + model.session_cycles() + 1;
endtask

// Registers read around the cycle done_o rises, in the start and CHECK cycles, and right after
// a CTRL.START write
task automatic prb_done_read();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_session_t bad;
  longint done_at;
  int unsigned ends;
  logic [31:0] data;
  logic [11:0] offsets[13] = '{OBL_REG_STATUS, OBL_REG_STATUS, OBL_REG_STATUS, OBL_REG_IRQ_STATUS,
                               OBL_REG_IRQ_STATUS, OBL_REG_IRQ_STATUS, OBL_REG_SESSIONS,
                               OBL_REG_SESSIONS, OBL_REG_SESSIONS, OBL_REG_CYCLES, OBL_REG_CYCLES,
                               OBL_REG_APPLIED, OBL_REG_CHECKPOINTS};
  int shifts[13] = '{-1, 0, 1, -1, 0, 1, -1, 0, 1, -1, 0, 0, 0};
  string names[13] = '{"STATUS", "STATUS", "STATUS", "IRQ_STATUS", "IRQ_STATUS", "IRQ_STATUS",
                       "SESSIONS", "SESSIONS", "SESSIONS", "CYCLES", "CYCLES", "APPLIED",
                       "CHECKPOINTS"};
  power_up();
  setup_core(core_of(170));
  no_mask(mask);
  s = base_session(4, 2);
  program_pr(s, mask);
  sys.normal(1, 2, 0, 0);
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h1);
  irq_enable_shadow = 7'h1;
  expected_result = RES_PASSED;

  // One read per session, in the last RELEASE cycle, the cycle done_o rises or the next
  foreach (offsets[i]) begin
    logic [31:0] expected;
    string what;
    what = $sformatf("%0s read %0s", names[i],
                     shifts[i] < 0 ? "in the last RELEASE cycle" :
                     shifts[i] == 0 ? "in the cycle done_o rises" : "one cycle after done_o rises");
    host.write(reg_at(OBL_REG_IRQ_STATUS), 32'h7F);
    irq_status_shadow = '0;
    case (offsets[i])
      OBL_REG_STATUS:
      expected = shifts[i] < 0 ? prb_status(1, 0, 0, OBL_PHASE_RELEASE, RES_NONE) :
          prb_status(0, 1, 1, OBL_PHASE_IDLE, RES_PASSED);
      OBL_REG_IRQ_STATUS: expected = shifts[i] > 0 ? 32'h1 : 32'h0;
      OBL_REG_SESSIONS: expected = 32'(sessions_expected + (shifts[i] > 0 ? 1 : 0));
      OBL_REG_CYCLES: expected = 32'(model.session_cycles());
      OBL_REG_APPLIED: expected = 32'(s.patterns);
      default: expected = 32'(model.checkpoints());
    endcase
    prb_start_done_at(done_at);
    ends = mon_ends;
    prb_check_at(reg_at(offsets[i]), done_at + shifts[i], expected, what);
    wait_done(1000, int'(ends));
    checks++;
    if (mon_done != done_at)
      error($sformatf("%0s: done_o rose in cycle %0d, %0d expected", what, mon_done, done_at));
    check_pass(what);
  end
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
  irq_enable_shadow = '0;
  expected_result = -1;

  // STATUS read in the start cycle and in the CHECK cycle of the next session
  for (int unsigned in_check = 0; in_check < 2; in_check++) begin
    string what;
    logic [31:0] expected;
    what = in_check ? "STATUS read in the CHECK cycle" : "STATUS read in the start cycle";
    expected = in_check ? prb_status(1, 0, 0, OBL_PHASE_CHECK, RES_NONE) :
        prb_status(0, 1, 1, OBL_PHASE_IDLE, RES_PASSED);
    wait_cycles(2);
    fork
      host.read(reg_at(OBL_REG_STATUS), data);
      begin
        repeat (1 - in_check) @(negedge clk);
        note_start();
        start = 1'b1;
        start_cycle = cycle;
        @(negedge clk);
        start = 1'b0;
        if (in_check && (done !== 1'b0 || pass !== 1'b0))
          error($sformatf("done_o %b pass_o %b in the CHECK cycle", done, pass));
      end
    join
    host.align();
    checks++;
    if (data !== expected) error($sformatf("%0s: %08h, %08h expected", what, data, expected));
    wait_done();
    check_pass(what);
  end

  // Polls right after CTRL.START: the first is sampled in CHECK, the second three cycles later,
  // after a configuration error has ended or in REQUEST
  bad = s;
  bad.interval = 0;
  write_session(bad);
  start_by_ctrl();
  host.read(reg_at(OBL_REG_STATUS), data);
  checks++;
  if (data !== prb_status(1, 0, 0, OBL_PHASE_CHECK, RES_NONE))
    error($sformatf("STATUS polled right after CTRL.START with INTERVAL 0: %08h, %08h expected",
                    data, prb_status(1, 0, 0, OBL_PHASE_CHECK, RES_NONE)));
  host.read(reg_at(OBL_REG_STATUS), data);
  if (data !== prb_status(0, 1, 0, OBL_PHASE_IDLE, RES_CONFIG_ERROR))
    error($sformatf("STATUS polled twice after CTRL.START with INTERVAL 0: %08h, %08h expected",
                    data, prb_status(0, 1, 0, OBL_PHASE_IDLE, RES_CONFIG_ERROR)));
  if (mon_done != start_cycle + 2)
    error($sformatf("configuration error: done_o rose %0d cycles after the strobe, 2 expected",
                    mon_done - start_cycle));
  check_end(outcome_none(RES_CONFIG_ERROR), "configuration error polled after CTRL.START");
  write_session(s);
  sys.normal(8, 8, 0, 0);
  start_by_ctrl();
  host.read(reg_at(OBL_REG_STATUS), data);
  checks++;
  if (data !== prb_status(1, 0, 0, OBL_PHASE_CHECK, RES_NONE))
    error($sformatf("STATUS polled right after CTRL.START: %08h, %08h expected", data,
                    prb_status(1, 0, 0, OBL_PHASE_CHECK, RES_NONE)));
  host.read(reg_at(OBL_REG_STATUS), data);
  if (data !== prb_status(1, 0, 0, OBL_PHASE_REQUEST, RES_NONE))
    error($sformatf("STATUS polled twice after CTRL.START: %08h, %08h expected", data,
                    prb_status(1, 0, 0, OBL_PHASE_REQUEST, RES_NONE)));
  wait_done();
  check_pass("session polled right after CTRL.START");
  sys.normal();
endtask

// Writes with PSLVERR by protection and alignment, unmapped words and their aliases; nothing
// changes
task automatic prb_pslverr();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_session_t bad;
  logic [15:0] words[$];
  logic [31:0] prior[$];
  logic [15:0] holes[$];
  logic [31:0] data;
  int unsigned requests;
  int unsigned ends;
  bit mapped[int unsigned];
  power_up();
  setup_core(core_of(171));
  no_mask(mask);
  s = base_session(4, 2);

  // Leave a result, interrupt bits and counts to protect
  run_pr("session before the error writes", s, mask);
  bad = s;
  bad.interval = 0;
  write_session(bad);
  start_by_pin();
  wait_done();
  check_end(outcome_none(RES_CONFIG_ERROR), "configuration error before the error writes");
  write_session(s);
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h40);

  // Snapshot of every mapped word
  prb_mapped_words(words);
  foreach (words[i]) begin
    host.read(words[i], data);
    prior.push_back(data);
    mapped[int'(words[i])] = 1'b1;
  end
  requests = mon_requests;
  ends = mon_ends;

  // Unprivileged writes and misaligned transfers inside every mapped word, every byte offset in
  // the single registers and one in turn in the tables
  foreach (words[i]) begin
    host.write_strb(words[i], ~prior[i], 4'hF, 3'b000, 1'b1);
    host.write_strb(words[i], ~prior[i], 4'hF, 3'b110, 1'b1);
    for (int unsigned b = 1; b < 4; b++) begin
      if (i >= PRB_SINGLE_WORDS && b != 1 + i % 3) continue;
      host.write(words[i] + 16'(b), '1, 1'b1);
      host.read(words[i] + 16'(b), data, 1'b1);
      checks++;
      if (data !== 32'h0)
        error($sformatf("misaligned read at 0x%03h returned %08h", words[i] + 16'(b), data));
    end
  end
  progress($sformatf("%0d mapped words written unprivileged and misaligned", words.size()));

  // Unmapped words: the gap before SEED, words past the build's widths and counts, aliases
  holes.push_back(16'h04C);
  for (int unsigned w = SEED_WORDS; w < 4; w++) holes.push_back(reg_at(OBL_REG_SEED, w));
  for (int unsigned w = MISR_WORDS; w < 8; w++) holes.push_back(reg_at(OBL_REG_FAIL_SIG, w));
  for (int unsigned w = MASK_WORDS; w < 32; w++) holes.push_back(reg_at(OBL_REG_MASK, w));
  for (int unsigned j = 0; j < 16; j++)
    for (int unsigned w = 0; w < 4; w++)
      if (j >= NUM_SIGS || w >= MISR_WORDS) holes.push_back(reg_at(OBL_REG_EXP_SIG, 4 * j + w));
  foreach (words[i]) holes.push_back(words[i] | (16'h200 << (i % 3)));
  foreach (holes[i]) begin
    checks++;
    if (mapped.exists(int'(holes[i]))) begin
      error($sformatf("0x%03h listed as a hole is mapped", holes[i]));
      continue;
    end
    host.read(holes[i], data, 1'b1);
    if (data !== 32'h0) error($sformatf("unmapped read at 0x%03h returned %08h", holes[i], data));
    host.write(holes[i], '1, 1'b1);
  end
  progress($sformatf("%0d unmapped words read and written", holes.size()));

  // Nothing changed and nothing started
  wait_cycles(4);
  foreach (words[i]) host.check(words[i], prior[i], '1, "mapped word after the error transfers");
  checks++;
  if (mon_requests != requests || mon_ends != ends || done !== 1'b1)
    error("an error write to CTRL or an alias started a session");
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
endtask

// One busy phase: STATUS, ignored starts and aborts, then CFG writes that must fail, up to the
// write whose PREADY cycle is the last of the window
task automatic prb_busy_phase(string name, int unsigned phase, longint last,
                              ref logic [15:0] words[$], ref logic [31:0] prior[$],
                              ref int unsigned next);
  /* verilator no_inline_task */
  int unsigned writes = 0;
  if (cycle + 2 > last) begin
    error($sformatf("%0s: no room for a transfer, cycle %0d, window ends %0d", name, cycle, last));
    return;
  end
  host.check(reg_at(OBL_REG_STATUS), prb_status(1, 0, 0, phase, RES_NONE), '1,
             $sformatf("STATUS in %0s", name));
  checks++;

  // start_i pulse, CTRL.START, CTRL.ABORT unprivileged and without PSTRB[0]: all ignored. Short
  // windows leave out the CTRL writes.
  fork
    begin
      @(negedge clk);
      start = 1'b1;
      @(negedge clk);
      start = 1'b0;
    end
  join_none
  if (last - cycle >= 20) begin
    host.write(reg_at(OBL_REG_CTRL), 32'h1);
    host.write_strb(reg_at(OBL_REG_CTRL), 32'h2, 4'hF, 3'b000, 1'b1);
    host.write_strb(reg_at(OBL_REG_CTRL), 32'h2, 4'b1110, 3'b001);
  end

  // A CFG write without strobes is still a write in a session
  if (cycle + 2 <= last) begin
    host.write_strb(words[next], ~prior[next], 4'h0, 3'b001, 1'b1);
    next = (next + 1) % words.size();
  end
  while (cycle + 2 <= last) begin
    host.write(words[next], ~prior[next], 1'b1);
    next = (next + 1) % words.size();
    writes++;
  end
  progress($sformatf("%0s: %0d CFG writes refused", name, writes));
endtask

// Every CFG word written in every phase of a session
task automatic prb_busy_writes();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  logic [15:0] words[$];
  logic [31:0] prior[$];
  int unsigned next = 0;
  longint c0;
  longint loop_end;
  longint cycles;
  logic [31:0] data;
  power_up();
  setup_core(core_of(174));
  no_mask(mask);
  s = base_session(6, 2);
  s.settle = 60;
  s.dead_pre = 15;
  s.dead_post = 3;
  s.reset_cycles = 40;
  program_pr(s, mask);
  loop_end = model.loop_end();
  cycles = model.session_cycles();
  prb_cfg_words(words);
  foreach (words[i]) begin
    host.read(words[i], data);
    prior.push_back(data);
  end
  sys.normal(30, 30, 30, 30);

  // Write completing in the CHECK cycle, the last EXP_SIG word
  wait_cycles(1);
  note_start();
  fork
    host.write(words[words.size()-1], ~prior[prior.size()-1], 1'b1);
    begin
      @(negedge clk);
      start = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
    end
  join
  host.align();

  // REQUEST until two cycles before the acknowledge is taken
  prb_busy_phase("REQUEST", OBL_PHASE_REQUEST, start_cycle + 30, words, prior, next);
  while (mon_grants == grants_at_start) @(negedge clk);
  @(negedge clk);
  host.align();
  c0 = mon_c0;
  prb_busy_phase("SETTLE", OBL_PHASE_SETTLE, c0 + s.settle - 1, words, prior, next);

  // Registers that are not CFG write in a session
  wait_cycle(c0 + s.settle);
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
  host.write(reg_at(OBL_REG_SESSIONS), 32'h0);
  sessions_expected = 0;
  host.check(reg_at(OBL_REG_SESSIONS), 32'h0, '1, "SESSIONS cleared in LOOP");
  prb_busy_phase("LOOP", OBL_PHASE_LOOP, c0 + loop_end - 1, words, prior, next);
  wait_cycle(c0 + loop_end);
  prb_busy_phase("STOP", OBL_PHASE_STOP, c0 + loop_end + s.dead_pre - 1, words, prior, next);
  wait_cycle(c0 + loop_end + s.dead_pre);
  prb_busy_phase("RESET", OBL_PHASE_RESET, c0 + cycles - 1, words, prior, next);
  wait_cycle(c0 + cycles);
  prb_busy_phase("RELEASE", OBL_PHASE_RELEASE, c0 + cycles + 28, words, prior, next);
  wait_done();
  sys.normal();
  check_pass("CFG writes, starts and refused aborts in every phase");
  foreach (words[i]) host.check(words[i], prior[i], '1, "CFG word after the writes in a session");
  checks++;
endtask

// Byte strobes on every writable register, and PSTRB[0] alone for CTRL, W1C and a counter
task automatic prb_strobes();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  logic [15:0] addrs[$];
  logic [31:0] fields[$];
  logic [3:0] strobes[8] = '{
      4'b0001, 4'b0010, 4'b0100, 4'b1000, 4'b0000, 4'b0110, 4'b1001, 4'b1111
  };
  longint at;
  power_up();
  setup_core(core_of(175));
  no_mask(mask);

  addrs = '{reg_at(OBL_REG_CFG), reg_at(OBL_REG_SHIFT_LEN), reg_at(OBL_REG_PATTERNS),
            reg_at(OBL_REG_INTERVAL), reg_at(OBL_REG_TIMING), reg_at(OBL_REG_STREAM_TIMEOUT),
            reg_at(OBL_REG_IRQ_ENABLE)};
  fields = '{32'h0F1F_FF73, 32'h0000_1FFF, 32'h01FF_FFFF, 32'h01FF_FFFF, 32'hFFFF_FFFF,
             32'h0000_FFFF, 32'h0000_007F};
  for (int unsigned w = 0; w < SEED_WORDS; w++) begin
    addrs.push_back(reg_at(OBL_REG_SEED, w));
    fields.push_back('1);
  end
  for (int unsigned w = 0; w < MASK_WORDS; w++) begin
    logic [31:0] field;
    for (int unsigned b = 0; b < 32; b++) field[b] = 32 * w + b < NUM_CHAINS;
    addrs.push_back(reg_at(OBL_REG_MASK, w));
    fields.push_back(field);
  end
  for (int unsigned w = 0; w < MISR_WORDS; w++) begin
    addrs.push_back(reg_at(OBL_REG_EXP_SIG, w));
    fields.push_back('1);
    addrs.push_back(reg_at(OBL_REG_EXP_SIG, 4 * (NUM_SIGS - 1) + w));
    fields.push_back('1);
  end

  // Each strobe pattern over random data, the bytes merged by the strobes
  foreach (addrs[i]) begin
    logic [31:0] held;
    held = '0;
    host.write(addrs[i], 32'h0);
    foreach (strobes[k]) begin
      logic [31:0] data;
      data = $urandom;
      host.write_strb(addrs[i], data, strobes[k], 3'b001);
      held = (held & ~prb_strobe_mask(strobes[k])) | (data & prb_strobe_mask(strobes[k]));
      host.check(addrs[i], held & fields[i], '1, $sformatf("0x%03h after a write with strobes %04b",
                                                            addrs[i], strobes[k]));
      checks++;
    end
  end
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
  progress($sformatf("%0d writable words, %0d strobe patterns each", addrs.size(), $size(strobes)));

  // CTRL.START with PSTRB[0] alone
  s = base_session(4, 2);
  program_pr(s, mask);
  note_start();
  host.write_strb(reg_at(OBL_REG_CTRL), 32'h1, 4'b0001, 3'b001);
  start_cycle = cycle;
  wait_done();
  check_pass("CTRL.START written with PSTRB 0001");

  // W1C and a counter clear with one strobe
  host.write_strb(reg_at(OBL_REG_IRQ_STATUS), 32'h1, 4'b0001, 3'b001);
  irq_status_shadow = '0;
  host.check(reg_at(OBL_REG_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS after a W1C with PSTRB 0001");
  host.write_strb(reg_at(OBL_REG_SESSIONS), 32'h0, 4'b1000, 3'b001);
  sessions_expected = 0;
  host.check(reg_at(OBL_REG_SESSIONS), 32'h0, '1, "SESSIONS after a write with PSTRB 1000");

  // CTRL.ABORT with PSTRB[0] alone, its strobe in a LOOP cycle
  at = model.load_start(1) + 2;
  start_by_pin();
  wait_session_cycle(at - 3);
  host.write_strb(reg_at(OBL_REG_CTRL), 32'h2, 4'b0001, 3'b001);
  if (session_cycle != at)
    error($sformatf("abort strobe in session cycle %0d, %0d wanted", session_cycle, at));
  wait_done();
  check_end(outcome_stopped(RES_ABORTED, at), "CTRL.ABORT written with PSTRB 0001");
  check_wave("CTRL.ABORT written with PSTRB 0001", at + 1);
endtask

// Limits of the configuration check beyond the existing cases
task automatic prb_cfg_limits();
  /* verilator no_inline_task */
  obl_session_t good;
  obl_session_t s;
  int unsigned wide;
  power_up();
  setup_core(core_of(177));
  good = base_session(4, 2);
  good.ack_timeout = 0;

  // NUM_SIGS x INTERVAL wider than the 25-bit fields
  wide = (1 << 25) / NUM_SIGS + 1;
  s = good; s.patterns = 1 << 24; s.interval = wide;
  cfg_case($sformatf("PATTERNS 2^24, INTERVAL %0d, NUM_SIGS x INTERVAL above 2^25", wide), s, 1);
  s = good; s.patterns = 1; s.interval = 32'h1FF_FFFF;
  cfg_case("INTERVAL at its field maximum", s, 1);
  s = good; s.patterns = 1 << 24; s.interval = (1 << 24) / NUM_SIGS;
  cfg_case("PATTERNS 2^24 in exactly NUM_SIGS checkpoints", s, 1);
  s.interval = (1 << 24) / NUM_SIGS - 1;
  cfg_case("PATTERNS 2^24 in NUM_SIGS + 1 checkpoints", s, 0);
  s = good; s.patterns = 32'h1FF_FFFF; s.interval = 32'h1FF_FFFF;
  cfg_case("PATTERNS at its field maximum", s, 0);
  s = good; s.patterns = (1 << 24) + (1 << 23); s.interval = 1 << 24;
  cfg_case("PATTERNS 2^24 + 2^23", s, 0);
  s = good; s.interval = 1; s.patterns = NUM_SIGS;
  cfg_case("INTERVAL 1, PATTERNS NUM_SIGS", s, 1);
  s.patterns = NUM_SIGS + 1;
  cfg_case("INTERVAL 1, PATTERNS NUM_SIGS + 1", s, 0);
  s = good; s.interval = 1000; s.patterns = 1000 * NUM_SIGS;
  cfg_case("INTERVAL 1000, PATTERNS 1000 x NUM_SIGS", s, 1);
  s.patterns = 1000 * NUM_SIGS + 1;
  cfg_case("INTERVAL 1000, PATTERNS 1000 x NUM_SIGS + 1", s, 0);

  // SHIFT_LEN
  s = good; s.shift_len = 32'h1FFF;
  cfg_case("SHIFT_LEN at its field maximum", s, 0);
  s = good; s.shift_len = 2 * MAX_SHIFT;
  cfg_case("SHIFT_LEN twice MAX_SHIFT", s, 0);
  s = good; s.shift_len = 1;
  cfg_case("SHIFT_LEN 1", s, 1);

  // SETTLE against DEAD_POST at 15, SETTLE 0
  s = good; s.dead_post = 15; s.settle = 14;
  cfg_case("DEAD_POST 15, SETTLE 14", s, 0);
  s.settle = 15;
  cfg_case("DEAD_POST 15, SETTLE 15", s, 1);
  s = good; s.settle = 0;
  cfg_case("SETTLE 0", s, 0);

  // Every field at its largest legal value at once
  s = good;
  s.settle = 255; s.reset_cycles = 255; s.dead_pre = 15; s.dead_post = 15; s.capture = 4;
  s.shift_div = 16; s.init_steps = 15; s.stop_on_fail = 1'b1; s.stream_timeout = 32'hFFFF;
  s.ack_timeout = 0; s.shift_len = MAX_SHIFT;
  cfg_case("every field at its largest legal value", s, 1);
  s.mode = 1'b1;
  cfg_case("every field at its largest legal value, deterministic", s, DET_EN);

  // Seeds with a single bit set at the ends of the ring and of each word
  for (int unsigned n = 0; n < 4; n++) begin
    int unsigned positions[4] = '{0, 31, 32 * (SEED_WORDS - 1), RING_W - 1};
    s = good;
    s.seed = '0;
    s.seed[positions[n]] = 1'b1;
    cfg_case($sformatf("SEED with only bit %0d set", positions[n]), s, 1);
  end
endtask

// Starts back to back, CTRL with both strobes, abort_i held over starts and ends, start_i held
task automatic prb_back_to_back();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  longint done_at;
  longint at;
  int unsigned requests;
  int unsigned ends;
  power_up();
  setup_core(core_of(182));
  no_mask(mask);
  s = base_session(4, 2);
  program_pr(s, mask);
  sys.normal(1, 2, 0, 0);

  // CTRL.START strobe in the last RELEASE cycle: ignored
  prb_start_done_at(done_at);
  requests = mon_requests;
  wait_cycle(done_at - 4);
  host.write(reg_at(OBL_REG_CTRL), 32'h1);
  wait_done(1000);
  wait_cycles(20);
  checks++;
  if (mon_requests != requests || done !== 1'b1)
    error("a CTRL.START strobe in the last RELEASE cycle started a session");
  check_pass("CTRL.START strobe in the last RELEASE cycle");

  // CTRL.START strobe in the cycle done_o rises: the next session starts at once
  prb_start_done_at(done_at);
  ends = mon_ends;
  wait_cycle(done_at - 3);
  note_start();
  host.write(reg_at(OBL_REG_CTRL), 32'h1);
  start_cycle = cycle;
  checks++;
  if (start_cycle != done_at)
    error($sformatf("start strobe in cycle %0d, done_o rises in %0d", start_cycle, done_at));
  if (done !== 1'b1 || pass !== 1'b1)
    error($sformatf("done_o %b pass_o %b in the cycle done_o rises", done, pass));
  sessions_expected++;
  irq_status_shadow[RES_PASSED-1] = 1'b1;
  @(negedge clk);
  host.align();
  if (done !== 1'b0) error("done_o still high in the CHECK cycle of a session started as it rose");
  wait_done(100000, int'(ends) + 1);
  check_pass("CTRL.START strobe in the cycle done_o rises");

  // CTRL with START and ABORT in IDLE: the session starts and runs
  note_start();
  host.write(reg_at(OBL_REG_CTRL), 32'h3);
  start_cycle = cycle;
  wait_done();
  check_pass("CTRL with START and ABORT in IDLE");

  // CTRL with START and ABORT in LOOP: an abort
  at = model.load_start(1) + 5;
  start_by_pin();
  wait_session_cycle(at - 3);
  host.write(reg_at(OBL_REG_CTRL), 32'h3);
  if (session_cycle != at)
    error($sformatf("CTRL strobes in session cycle %0d, %0d wanted", session_cycle, at));
  wait_done();
  check_end(outcome_stopped(RES_ABORTED, at), "CTRL with START and ABORT in LOOP");
  check_loads("CTRL with START and ABORT in LOOP", loads_by(at));
  check_wave("CTRL with START and ABORT in LOOP", at + 1);
  checks++;
  if (mon_requests != requests_at_start + 1) error("CTRL.START in LOOP started another request");

  // abort_i held high across a start by start_i and by CTRL.START
  abort_hold = 1'b1;
  wait_cycles(3);
  start_by_pin();
  wait_done();
  check_end(outcome_none(RES_ABORTED), "abort_i held across start_i");
  checks++;
  if (mon_requests != requests_at_start || mon_done != start_cycle + 2)
    error($sformatf({"abort_i held across start_i: %0d requests, done_o %0d cycles after the ",
                     "start, 0 and 2 expected"}, mon_requests - requests_at_start,
                    mon_done - start_cycle));
  start_by_ctrl();
  wait_done();
  check_end(outcome_none(RES_ABORTED), "abort_i held across CTRL.START");
  if (mon_requests != requests_at_start || mon_done != start_cycle + 2)
    error($sformatf({"abort_i held across CTRL.START: %0d requests, done_o %0d cycles after the ",
                     "strobe, 0 and 2 expected"}, mon_requests - requests_at_start,
                    mon_done - start_cycle));
  abort_hold = 1'b0;
  wait_cycles(2);
  start_by_pin();
  wait_done();
  check_pass("session after abort_i fell");

  // abort_i rising in LOOP and held through STOP, RESET, RELEASE and into IDLE
  at = model.load_start(2) + 1;
  start_by_pin();
  wait_session_cycle(at);
  abort_session = at;
  #1;
  abort_hold = 1'b1;
  wait_done();
  wait_cycles(10);
  abort_hold = 1'b0;
  abort_session = -1;
  check_end(outcome_stopped(RES_ABORTED, at), "abort_i held from LOOP into IDLE");
  check_loads("abort_i held from LOOP into IDLE", loads_by(at));
  check_wave("abort_i held from LOOP into IDLE", at + 1);

  // start_i held high through a session and after it: one session
  @(negedge clk);
  note_start();
  start = 1'b1;
  start_cycle = cycle;
  host.align();
  wait_done();
  wait_cycles(30);
  checks++;
  if (mon_requests != requests_at_start + 1) error("start_i held high started another session");
  start = 1'b0;
  check_pass("start_i held high through a session");
  start_by_pin();
  wait_done();
  check_pass("start_i raised again");
  sys.normal();
endtask

// Timing fields at their largest and smallest values
task automatic prb_field_limits();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_core_cfg_t core;
  power_up();
  setup_core(core_of(183));
  no_mask(mask);

  // Largest: CAPTURE 4, DEAD_PRE and DEAD_POST 15, SHIFT_DIV 16, SETTLE and RESET_CYCLES 255,
  // INIT_STEPS 15 unused in pseudo-random mode
  s = base_session(3, 1);
  s.capture = 4;
  s.dead_pre = 15;
  s.dead_post = 15;
  s.shift_div = 16;
  s.init_steps = 15;
  s.settle = 255;
  s.reset_cycles = 255;
  s.stop_on_fail = 1'b1;
  run_pr("every timing field at its maximum, pseudo-random", s, mask);
  if (DET_EN) begin
    run_det("every timing field at its maximum, deterministic", s, 1'b1, mask, 1'b1);
    src.clear();
  end

  // Smallest: one-flop chains and every field at 1
  core = core_of(184, 0, 1);
  core.min_len = 1;
  core.max_len = 1;
  setup_core(core);
  s = base_session(1, 1);
  s.shift_len = 1;
  s.capture = 1;
  s.dead_pre = 1;
  s.dead_post = 1;
  s.shift_div = 1;
  s.settle = 1;
  s.reset_cycles = 1;
  run_pr("one pattern, every field at 1", s, mask);
  s.patterns = NUM_SIGS;
  s.interval = 1;
  run_pr("SHIFT_LEN 1, a checkpoint per pattern", s, mask, 1'b1);

  // Deterministic at SHIFT_LEN 1, DEAD_POST and SETTLE at the stream rate rule
  if (DET_EN) begin
    s.dead_post = 4;
    s.settle = MASK_WORDS + 4;
    s.init_steps = 0;
    run_det("deterministic, SHIFT_LEN 1, INIT_STEPS 0", s, 1'b0, mask);
    s.init_steps = 1;
    run_det("deterministic, SHIFT_LEN 1, INIT_STEPS 1, a mask in every record", s, 1'b1, mask,
            1'b1);
    src.clear();
  end
endtask

// Sixteen checkpoints: the five-bit fields at 16, the last EXP_SIG slot, every FAIL_SIG word
task automatic prb_sig16();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_vec_t wrong[];
  obl_outcome_t exp;
  obl_core_cfg_t core;
  if (NUM_SIGS != 16) begin
    error("sixteen checkpoints need a build with NUM_SIGS 16");
    return;
  end
  power_up();

  // Short chains keep the 512-chain sessions brief
  core = core_of(186);
  core.min_len = 2;
  core.max_len = 4;
  setup_core(core);
  no_mask(mask);
  s = base_session(16, 1);
  s.shift_len = 4;
  program_pr(s, mask);

  // Every checkpoint fails
  wrong = model.sig;
  foreach (wrong[j]) wrong[j] ^= obl_vec_t'(1) << ((7 * j) % MISR_W);
  write_sigs(wrong);
  start_by_ctrl();
  wait_done();
  exp = model.outcome(model.sig, wrong);
  check_end(exp, "sixteen checkpoints, every one failing");
  host.check(reg_at(OBL_REG_CHECKPOINTS), 32'h0000_1010, '1, "CHECKPOINTS with sixteen failing");
  checks++;

  // Only the last fails; STOP_ON_FAIL set has no effect on it
  wrong = model.sig;
  wrong[15][MISR_W-1] ^= 1'b1;
  s.stop_on_fail = 1'b1;
  model.cfg.stop_on_fail = 1'b1;
  host.write(reg_at(OBL_REG_CFG), cfg_word(s));
  cfg_now = held(s);
  write_sigs(wrong);
  host.check(reg_at(OBL_REG_EXP_SIG, 4 * 15 + MISR_WORDS - 1), wrong[15][32*(MISR_WORDS-1)+:32], '1,
             "last word of EXP_SIG 15");
  start_by_pin();
  wait_done();
  exp = model.outcome(model.sig, wrong);
  check_end(exp, "sixteen checkpoints, the last failing, STOP_ON_FAIL 1");
  host.check(reg_at(OBL_REG_CHECKPOINTS), 32'h000F_0110, '1,
             "CHECKPOINTS with the last of sixteen failing");
  check_loads("sixteen checkpoints, the last failing", s.patterns);
  check_wave("sixteen checkpoints, the last failing");
endtask

// Records with a mask mixed with records without one over a static MASK, and record bits the block
// must ignore: mask bits at and above NUM_CHAINS and the padding after the last step, both set
task automatic prb_record_bits();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  logic [31:0] beyond;
  logic [31:0] padding;
  int unsigned bits;
  if (!DET_EN) begin
    error("stream records need a build with DET_EN 1");
    return;
  end
  power_up();
  setup_core(core_of(185));
  beyond = NUM_CHAINS % 32 == 0 ? 32'h0 : ~((32'h1 << (NUM_CHAINS % 32)) - 1);

  // Static MASK on chain 0 and one chain in three; odd records carry a mask that leaves chain 0
  random_mask(mask, 3);
  mask[0] = 1'b1;
  s = base_session(6, 3);
  s.mode = 1'b1;
  s.init_steps = 2;
  if ((s.init_steps + s.shift_len) * NUM_INPUTS % 32 == 0) s.init_steps++;
  bits = (s.init_steps + s.shift_len) * NUM_INPUTS;
  padding = ~((32'h1 << (bits % 32)) - 1);
  model_session(s, mask);
  for (int unsigned k = 0; k < s.patterns; k++) begin
    obl_chan_t steps[];
    bit record_mask[];
    steps = new[model.steps()];
    foreach (steps[n]) steps[n] = obl_chan_t'($urandom) & ((obl_chan_t'(1) << NUM_INPUTS) - 1);
    record_mask = new[NUM_CHAINS];
    foreach (record_mask[c]) record_mask[c] = c != 0 && $urandom % 4 == 0;
    model.set_record(k, steps, k[0], record_mask);
  end
  model.run(netlist);
  write_session(s);
  write_mask(mask);
  write_sigs(model.sig);
  src.clear();
  for (int unsigned k = 0; k < s.patterns; k++) begin
    logic [31:0] words[$];
    model.record(k, words);
    if (k[0]) words[MASK_WORDS] |= beyond;
    words[words.size()-1] |= padding & ($urandom | 32'h8000_0000);
    if (k == 0) src.push_record(k, words, obm_lbist_stream_src::REL_REQUEST);
    else src.push_record(k, words, obm_lbist_stream_src::REL_SESSION, model.load_start(k - 1));
  end
  progress($sformatf("mask bits %08h beyond the chains and padding %08h set in the records", beyond,
                     padding));
  start_by_ctrl();
  wait_done();
  check_pass("record masks mixed with the static MASK, ignored bits set");
  src.clear();
  no_mask(mask);

  // Static MASK written with every bit beyond the chains set, pseudo-random
  if (beyond != 0) begin
    s = base_session(4, 2);
    program_pr(s, mask);
    host.write(reg_at(OBL_REG_MASK, MASK_WORDS - 1), beyond);
    host.check(reg_at(OBL_REG_MASK, MASK_WORDS - 1), 32'h0, '1,
               "MASK written with the bits beyond the chains");
    start_by_pin();
    wait_done();
    check_pass("static MASK written with every bit beyond NUM_CHAINS set");
  end
endtask

// One cause in a session cycle: 0 abort_i, 1 CTRL.ABORT, 2 a lost acknowledge. Checkpoint 0
// fails, and its compare is made when it falls in or before that cycle.
task automatic prb_compare_case(string what, int unsigned cause, longint at, longint compare_at);
  /* verilator no_inline_task */
  obl_outcome_t exp;
  case (cause)
    1: begin
      start_by_pin();
      abort_ctrl_at(at);
      wait_done();
    end
    2: begin
      sys.drop(at);
      start_by_pin();
      wait_done();
      sys.normal();
    end
    default: begin
      abort_session = at;
      start_by_pin();
      wait_done();
      abort_session = -1;
    end
  endcase
  exp = cause == 2 ? outcome_lost(at) : outcome_stopped(RES_ABORTED, at);
  if (at >= compare_at) begin
    exp.failed = 1;
    exp.first = 0;
    exp.fail_sig = model.sig[0];
  end
  progress($sformatf("%0s: compare in session cycle %0d, cause in %0d", what, compare_at, at));
  check_end(exp, what);
  check_loads(what, loads_by(at));
  check_wave(what, at + 1);
endtask

// A compare due in the cycle an abort or a lost acknowledge is sampled is still made, one due
// the cycle after is not
task automatic prb_compare_meets();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_vec_t wrong[];
  longint compare_at;
  power_up();
  setup_core(core_of(191));
  no_mask(mask);
  s = base_session(6, 2);
  program_pr(s, mask);
  wrong = model.sig;
  wrong[0] ^= 1;
  write_sigs(wrong);
  compare_at = model.checkpoint_end(0) + 2;
  prb_compare_case("abort_i in the compare cycle", 0, compare_at, compare_at);
  prb_compare_case("abort_i the cycle before the compare", 0, compare_at - 1, compare_at);
  prb_compare_case("CTRL.ABORT strobe in the compare cycle", 1, compare_at, compare_at);
  prb_compare_case("acknowledge lost in the compare cycle", 2, compare_at, compare_at);
  prb_compare_case("acknowledge lost the cycle before the compare", 2, compare_at - 1, compare_at);

  // The abort comes a cycle before the stop of the failing checkpoint
  s.stop_on_fail = 1'b1;
  host.write(reg_at(OBL_REG_CFG), cfg_word(s));
  cfg_now = held(s);
  prb_compare_case("abort_i in the compare cycle, STOP_ON_FAIL 1", 0, compare_at, compare_at);
endtask

// A deterministic session after one that ended with its stream part taken: an abort with the
// source far ahead, a lost acknowledge, a header mismatch
task automatic prb_det_after_stop();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  longint at;
  if (!DET_EN) begin
    error("deterministic sessions need a build with DET_EN 1");
    return;
  end
  power_up();
  setup_core(core_of(192));
  no_mask(mask);
  s = base_session(6, 2);
  s.init_steps = 2;
  s.stream_timeout = 0;
  for (int unsigned n = 0; n < 3; n++) begin
    string what;
    at = 0;
    case (n)
      0: begin
        what = "abort with every record offered at once";
        program_det(s, 1'b1, mask);
        src.clear();
        queue_records(1'b0);
        at = model.load_start(2) + 3;
        abort_session = at;
        start_by_ctrl();
        wait_done();
        abort_session = -1;
        check_end(outcome_stopped(RES_ABORTED, at), what);
        check_loads(what, loads_by(at));
      end
      1: begin
        what = "acknowledge lost with every record offered at once";
        program_det(s, 1'b1, mask);
        src.clear();
        queue_records(1'b0);
        at = model.load_start(3) + 1;
        sys.drop(at);
        start_by_pin();
        wait_done();
        sys.normal();
        check_end(outcome_lost(at), what);
        check_loads(what, loads_by(at));
      end
      default: begin
        what = "wrong marker in record 3";
        header_case(what, s, 3, 0);
      end
    endcase
    progress($sformatf("%0s: %0d words taken", what, src.words_taken()));

    // Next session from a fresh stream
    program_det(s, 1'b1, mask);
    src.clear();
    queue_records(1'b1);
    start_by_pin();
    wait_done();
    check_pass($sformatf("deterministic session after the %0s", what));
  end
  src.clear();
endtask

// ACK_TIMEOUT at 1, and 0 past 65,536 cycles
task automatic prb_ack_zero();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(187));
  no_mask(mask);
  s = base_session(4, 2);

  // ACK_TIMEOUT 1 takes an acknowledge in the first REQUEST cycle, one cycle later times out
  s.ack_timeout = 1;
  program_pr(s, mask);
  sys.normal(0, 0);
  start_by_pin();
  wait_done();
  check_pass("ACK_TIMEOUT 1, acknowledge in the first REQUEST cycle");
  sys.normal(1, 1);
  start_by_ctrl();
  wait_done();
  check_end(outcome_none(RES_ACK_TIMEOUT),
            "ACK_TIMEOUT 1, acknowledge in the second REQUEST cycle");
  checks++;
  if (mon_req_fall != mon_req_rise + 1)
    error($sformatf("ACK_TIMEOUT 1: request withdrawn %0d cycles after it rose, 1 expected",
                    mon_req_fall - mon_req_rise));
  sys.normal();
  wait_cycles(8);

  // ACK_TIMEOUT 0 still waits after 66,000 cycles
  s.ack_timeout = 0;
  write_session(s);
  sys.silent = 1'b1;
  start_by_pin();
  wait_cycles(66000);
  checks++;
  if (done !== 1'b0 || cut_req !== 1'b1)
    error("ACK_TIMEOUT 0: the request ended within 66,000 cycles");
  progress("ACK_TIMEOUT 0: request still up after 66,000 cycles");
  sys.silent = 1'b0;
  wait_done();
  check_pass("ACK_TIMEOUT 0, acknowledge after 66,000 cycles");
  sys.normal();
endtask

// ACK_TIMEOUT at its maximum, 65,535
task automatic prb_ack_max();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(189));
  no_mask(mask);
  s = base_session(4, 2);
  s.ack_timeout = 65535;
  write_session(s);
  sys.silent = 1'b1;
  start_by_pin();
  wait_done(100000);
  sys.normal();
  check_end(outcome_none(RES_ACK_TIMEOUT), "ACK_TIMEOUT 65,535");
  checks++;
  if (mon_req_fall != mon_req_rise + 65535)
    error($sformatf("ACK_TIMEOUT 65,535: request withdrawn %0d cycles after it rose",
                    mon_req_fall - mon_req_rise));
endtask

// STREAM_TIMEOUT 0 past 65,536 cycles of starvation
task automatic prb_stream_zero();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_outcome_t exp;
  longint measured;
  if (!DET_EN) begin
    error("stream timeouts need a build with DET_EN 1");
    return;
  end
  power_up();
  setup_core(core_of(188));
  no_mask(mask);
  s = base_session(4, 2);
  s.init_steps = 1;

  // A step starved for 66,000 cycles waits, the session then passes
  s.stream_timeout = 0;
  program_det(s, 1'b0, mask);
  src.clear();
  queue_records(1'b1);
  src.limit = model.record_words(1'b0) + 2;
  start_by_ctrl();
  wait_cycles(66000);
  checks++;
  if (done !== 1'b0 || cut_req !== 1'b1) error("STREAM_TIMEOUT 0: the starved session ended");
  progress("STREAM_TIMEOUT 0: step still waiting after 66,000 cycles");
  src.limit = -1;
  wait_done();
  measured = mon_release - mon_c0;
  exp = outcome_pass();
  if (measured < exp.cycles + 65536)
    error($sformatf("STREAM_TIMEOUT 0: %0d session cycles, at least %0d expected", measured,
                    exp.cycles + 65536));
  exp.cycles = measured;
  check_end(exp, "STREAM_TIMEOUT 0, 66,000 cycles starved");
  check_loads("STREAM_TIMEOUT 0, 66,000 cycles starved", s.patterns);
  check_stream("STREAM_TIMEOUT 0, 66,000 cycles starved", session_words(),
               model.loop_end() + measured - outcome_pass().cycles);
  src.clear();
endtask

// STREAM_TIMEOUT at its maximum ends the session in the 65,535th waiting cycle
task automatic prb_stream_max();
  /* verilator no_inline_task */
  obl_session_t s;
  if (!DET_EN) begin
    error("stream timeouts need a build with DET_EN 1");
    return;
  end
  power_up();
  setup_core(core_of(190));
  s = base_session(4, 2);
  s.init_steps = 1;
  s.stream_timeout = 65535;
  starve_case("STREAM_TIMEOUT 65,535, source stops before the header of record 1", s, 1, 0, 1'b0);
  src.clear();
endtask

// Check the core model's own capture evaluation against the netlist class's, on the netlists of
// t_detect, t_clean and the default build
task automatic prb_core_capture();
  /* verilator no_inline_task */
  int unsigned seeds[3] = '{51, 61, 1};
  int unsigned unknowns[3] = '{0, 4, 4};
  foreach (seeds[i]) begin
    obl_core_cfg_t c = core_of(seeds[i], unknowns[i]);
    if (i < 2) begin
      c.min_len = 2;
      c.max_len = 6;
    end
    setup_core(c);
    progress($sformatf("netlist seed %0d: %0d flops, %0d gates, %0d unknown sources", seeds[i],
                       netlist.num_flops, netlist.num_gates, unknowns[i]));
    void'(u_core.check_capture(2, 8, 300 + i));
    checks++;
  end
endtask

task automatic obl_run_probe(string name);
  /* verilator no_inline_task */
  case (name)
    "p_core_capture": prb_core_capture();
    "p_done_read": prb_done_read();
    "p_pslverr": prb_pslverr();
    "p_busy_writes": prb_busy_writes();
    "p_strobes": prb_strobes();
    "p_cfg_limits": prb_cfg_limits();
    "p_back_to_back": prb_back_to_back();
    "p_field_limits": prb_field_limits();
    "p_sig16": prb_sig16();
    "p_record_bits": prb_record_bits();
    "p_compare_meets": prb_compare_meets();
    "p_det_after_stop": prb_det_after_stop();
    "p_ack_zero": prb_ack_zero();
    "p_ack_max": prb_ack_max();
    "p_stream_zero": prb_stream_zero();
    "p_stream_max": prb_stream_max();
    default: error($sformatf("unknown probe %s", name));
  endcase
endtask
