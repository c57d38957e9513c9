// Logic BIST directed tests

// Reset from power-up
task automatic power_up(int unsigned cycles = 4);
  /* verilator no_inline_task */
  rst_n = 1'b0;
  @(negedge clk);
  reset_now(cycles);
  irq_known = 1'b1;
endtask

function automatic obl_vec_t random_seed();
  obl_vec_t seed = {$urandom, $urandom, $urandom, $urandom} & width_mask(RING_W);
  if (seed == 0) seed = 1;
  return seed;
endfunction

// Short session on the build's chains, SETTLE long enough for the stream rate rule
function automatic obl_session_t base_session(int unsigned patterns, int unsigned interval);
  obl_session_t s = default_session();
  s.shift_len = CHAIN_LEN;
  s.patterns = patterns;
  s.interval = patterns > NUM_SIGS * interval ? (patterns + NUM_SIGS - 1) / NUM_SIGS : interval;
  s.settle = MASK_WORDS + 6;
  s.seed = random_seed();
  return s;
endfunction

function automatic void random_mask(ref bit mask[], input int unsigned one_in);
  mask = new[NUM_CHAINS];
  foreach (mask[c]) mask[c] = ($urandom % one_in) == 0;
endfunction

// Wait for a session cycle, returning at the falling edge that opens it
task automatic wait_session_cycle(longint at, longint limit = 200000);
  /* verilator no_inline_task */
  longint deadline = cycle + limit;
  while (session_cycle != at && cycle < deadline) @(negedge clk);
  host.align();
  if (session_cycle != at) error($sformatf("session cycle %0d never came", at));
endtask

task automatic wait_cycle(longint at);
  /* verilator no_inline_task */
  while (cycle < at) @(negedge clk);
  host.align();
endtask

// CTRL.ABORT whose strobe falls in a session cycle: setup three cycles before
task automatic abort_ctrl_at(longint at);
  /* verilator no_inline_task */
  wait_session_cycle(at - 3);
  abort_by_ctrl();
  if (session_cycle != at) error($sformatf("CTRL.ABORT strobe in session cycle %0d, %0d wanted",
                                           session_cycle, at));
endtask

// Patterns whose load reached its first capture pulse by a cycle
function automatic int unsigned loads_by(longint at);
  int unsigned count = 0;
  for (int unsigned k = 0; k < model.cfg.patterns; k++) if (model.first_capture(k) <= at) count++;
  return count;
endfunction

// Request timing: cut_req_o rises in the first REQUEST cycle, two after the start
function automatic void check_request(string what);
  if (mon_requests != requests_at_start + 1)
    error($sformatf("%0s: %0d requests, 1 expected", what, mon_requests - requests_at_start));
  else if (mon_req_rise != start_cycle + 2)
    error($sformatf("%0s: cut_req_o rose %0d cycles after the start, 2 expected", what,
                    mon_req_rise - start_cycle));
endfunction

// Words taken: exactly the session's, within the session's REQUEST to LOOP
function automatic void check_stream(string what, int unsigned words, longint stop_start = -1);
  int unsigned junk = 0;
  longint loop_end = stop_start >= 0 ? stop_start : model.loop_end();
  checks++;
  foreach (src.taken[i]) if (src.taken[i].record < 0) junk++;
  if (src.words_taken() != words || junk != 0)
    error($sformatf("%0s: %0d words taken (%0d past the session's), %0d expected", what,
                    src.words_taken(), junk, words));
  if (src.taken.size() != 0) begin
    if (src.taken[0].cycle < start_cycle + 2)
      error($sformatf("%0s: first word taken %0d cycles after the start, before REQUEST", what,
                      src.taken[0].cycle - start_cycle));
    if (mon_c0 >= 0 && src.taken[$].cycle >= mon_c0 + loop_end)
      error($sformatf("%0s: a word taken in session cycle %0d, after LOOP ended at %0d", what,
                      src.taken[$].cycle - mon_c0, loop_end));
  end
endfunction

// Checks of a session that ran to its end without waits
task automatic check_pass(string what);
  /* verilator no_inline_task */
  check_end(outcome_pass(), what);
  check_loads(what, model.cfg.patterns);
  check_wave(what);
  check_periods(what);
  check_request(what);
  if (model.cfg.mode) check_stream(what, session_words());
endtask

task automatic run_pr(string what, obl_session_t s, bit mask[], bit by_pin = 1'b0);
  /* verilator no_inline_task */
  program_pr(s, mask);
  start_session(by_pin);
  wait_done();
  check_pass(what);
endtask

task automatic run_det(string what, obl_session_t s, bit with_masks, bit mask[],
                       bit by_pin = 1'b0);
                         /* verilator no_inline_task */
  program_det(s, with_masks, mask);
  src.clear();
  queue_records(1'b1);
  start_session(by_pin);
  wait_done();
  check_pass(what);
endtask

// Pseudo-random sessions pass with the model's signatures
task automatic test_pr_pass();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(11));
  no_mask(mask);

  // Register defaults, the full session on the default build
  s = NUM_CHAINS == 64 ? default_session() : base_session(32, 8);
  if (NUM_CHAINS == 64) s.seed = random_seed();
  run_pr("defaults", s, mask);

  // Slow shifts, long gaps and masked chains, started by start_i
  s = base_session(NUM_CHAINS > 64 ? 8 : 24, 8);
  s.shift_div = 3;
  s.capture = 3;
  s.dead_pre = 3;
  s.dead_post = 4;
  s.settle = MASK_WORDS + 7;
  s.reset_cycles = 5;
  random_mask(mask, 4);
  run_pr("SHIFT_DIV 3, CAPTURE 3, one chain in four masked", s, mask, 1'b1);

  // Loads longer than the longest chain, one-cycle gaps on a core with prompt scan enable
  setup_core(core_of(12, 0, 1));
  s = base_session(6, 2);
  s.shift_len = CHAIN_LEN + 5;
  s.capture = 4;
  s.dead_pre = 1;
  s.dead_post = 1;
  s.settle = 1;
  s.reset_cycles = 1;
  no_mask(mask);
  run_pr("SHIFT_LEN above the longest chain, one-cycle gaps", s, mask);

  // Every chain masked
  setup_core(core_of(13));
  s = base_session(4, 1);
  foreach (mask[c]) mask[c] = 1'b1;
  run_pr("every chain masked", s, mask, 1'b1);
endtask

// Deterministic sessions pass with the model's records and signatures
task automatic test_det_pass();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_outcome_t exp;
  longint measured;
  power_up();
  if (!DET_EN) begin
    error("deterministic sessions need a build with DET_EN 1");
    return;
  end
  setup_core(core_of(21));
  no_mask(mask);

  s = base_session(16, 4);
  s.init_steps = 3;
  run_det("steady source, INIT_STEPS 3", s, 1'b0, mask);

  // Static mask, slow shifts, two capture pulses, every init step the ring takes
  s = base_session(12, 3);
  s.init_steps = 15;
  s.shift_div = 2;
  s.capture = 2;
  random_mask(mask, 3);
  run_det("static mask, SHIFT_DIV 2, INIT_STEPS 15", s, 1'b0, mask, 1'b1);

  // Random stalls at any time: steps wait, nothing is lost
  s = base_session(12, 3);
  s.init_steps = 2;
  s.stream_timeout = 0;
  no_mask(mask);
  program_det(s, 1'b1, mask);
  src.clear();
  queue_records(1'b0);
  src.stall_pm = 600;
  start_by_ctrl();
  wait_done();
  measured = mon_release - mon_c0;
  exp = outcome_pass();
  if (measured < exp.cycles)
    error($sformatf("stalled source: %0d session cycles, fewer than the %0d without waits", measured,
                    exp.cycles));
  progress($sformatf("stalled source: %0d cycles without a word offered, %0d cycles of waits",
                     src.stall_cycles, measured - exp.cycles));
  exp.cycles = measured;
  check_end(exp, "stalled source, masks in records");
  check_loads("stalled source", s.patterns);
  check_stream("stalled source", session_words(), model.loop_end() + measured - outcome_pass().cycles);
  src.clear();
endtask

// A stuck-at fault fails at the checkpoint the model predicts
task automatic test_fault();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_fault_t fault;
  obl_outcome_t exp;
  int first = -1;
  longint stop_at;
  power_up();
  setup_core(core_of(31));
  no_mask(mask);
  s = base_session(8 * NUM_SIGS, 8);
  model_session(s, mask);
  model.run(netlist);

  // A fault whose first failing checkpoint leaves checkpoints after it
  for (int unsigned tries = 0; tries < 400 && !(first >= 1 && first + 2 <= int'(model.checkpoints()));
       tries++) begin
    fault = netlist.fault_at($urandom % netlist.num_faults());
    first = model.fault_checkpoint(fault);
  end
  if (!(first >= 1 && first + 2 <= int'(model.checkpoints()))) begin
    error("no fault found that fails first at a middle checkpoint");
    return;
  end
  progress($sformatf("fault %0s, first failing checkpoint %0d of %0d", netlist.fault_name(fault),
                     first, model.checkpoints()));
  write_session(s);
  write_mask(mask);
  write_sigs(model.sig);
  u_core.set_fault(fault);

  // STOP_ON_FAIL off: the session runs to its end
  exp = model.fault_outcome(fault);
  start_by_ctrl();
  wait_done();
  check_end(exp, "fault, STOP_ON_FAIL 0");
  check_loads("fault, STOP_ON_FAIL 0", s.patterns);
  check_wave("fault, STOP_ON_FAIL 0");

  // STOP_ON_FAIL on: stops as an abort in cycle e + 3
  s.stop_on_fail = 1'b1;
  model.cfg.stop_on_fail = 1'b1;
  host.write(reg_at(OBL_REG_CFG), cfg_word(s));
  cfg_now = held(s);
  exp = model.fault_outcome(fault);
  stop_at = model.checkpoint_end(first) + 3;
  start_by_pin();
  wait_done();
  check_end(exp, "fault, STOP_ON_FAIL 1");
  check_loads("fault, STOP_ON_FAIL 1", loads_by(stop_at));
  check_wave("fault, STOP_ON_FAIL 1", stop_at + 1);
  u_core.clear_fault();
endtask

// Checkpoints when PATTERNS is not a multiple of INTERVAL
task automatic test_interval();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  int unsigned shapes[4][2] = '{'{50, 16}, '{7, 3}, '{5, 9}, '{3 * NUM_SIGS, 3}};
  power_up();
  setup_core(core_of(41));
  no_mask(mask);
  foreach (shapes[i]) begin
    if (shapes[i][0] > NUM_SIGS * shapes[i][1]) continue;
    s = base_session(shapes[i][0], shapes[i][1]);
    run_pr($sformatf("PATTERNS %0d, INTERVAL %0d", s.patterns, s.interval), s, mask, i[0]);
  end
endtask

// LDR-1: a source that stops at the last word of the last record
task automatic test_ldr1();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(51));
  no_mask(mask);
  s = base_session(10, 5);
  s.init_steps = 1;
  s.stream_timeout = 64;
  program_det(s, 1'b1, mask);
  src.clear();
  queue_records(1'b1);
  src.limit = session_words();
  start_by_ctrl();
  wait_done();
  check_pass("source stops at the last word");

  // Words past the session's are offered and never taken
  src.clear();
  queue_records(1'b1);
  src.junk = 1'b1;
  start_by_pin();
  wait_done();
  check_pass("source offers words past the last record");
  src.clear();
endtask

// LDR-2: a mask in every record, the pattern period as the formula
task automatic test_ldr2();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(61));
  no_mask(mask);
  s = base_session(12, (12 + NUM_SIGS - 1) / NUM_SIGS);
  run_det($sformatf("a mask in every record, %0d chains", NUM_CHAINS), s, 1'b1, mask);
  progress($sformatf("record of %0d words, pattern period %0d cycles", model.record_words(1'b1),
                     model.period()));

  s = base_session(12, 2);
  s.init_steps = 4;
  s.capture = 2;
  run_det($sformatf("a mask in every record, INIT_STEPS 4, %0d chains", NUM_CHAINS), s, 1'b1, mask,
          1'b1);
  src.clear();
endtask

// Abort one session in a session cycle, by pin or CTRL.ABORT, and check everything
task automatic abort_case(string what, obl_session_t s, bit mask[], longint at, bit by_ctrl);
  /* verilator no_inline_task */
  obl_outcome_t exp;
  program_pr(s, mask);
  if (by_ctrl) begin
    start_by_pin();
    abort_ctrl_at(at);
  end else begin
    abort_session = at;
    start_by_pin();
  end
  wait_done();
  abort_session = -1;
  if (at < model.loop_end()) begin
    exp = outcome_stopped(RES_ABORTED, at);
    check_end(exp, what);
    check_loads(what, loads_by(at));
    check_wave(what, at + 1);
  end else begin
    check_end(outcome_pass(), what);
    check_loads(what, s.patterns);
    check_wave(what);
  end
endtask

// LDR-3: scan enable late in the core, an abort in every phase, the core reset at every end
task automatic test_ldr3();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  longint loop_end;
  longint cases[$];
  string names[$];
  power_up();
  setup_core(core_of(71, 0, 3));
  no_mask(mask);
  s = base_session(6, 2);
  s.dead_pre = 3;
  s.dead_post = 3;
  s.capture = 2;
  model_session(s, mask);
  loop_end = model.loop_end();

  // Abort in REQUEST, before the acknowledge
  program_pr(s, mask);
  sys.normal(6, 6);
  @(negedge clk);
  abort_abs = cycle + 4;
  note_start();
  start = 1'b1;
  start_cycle = cycle;
  @(negedge clk);
  start = 1'b0;
  wait_done();
  abort_abs = -1;
  check_end(outcome_none(RES_ABORTED), "abort in REQUEST");
  if (mon_req_fall != start_cycle + 5)
    error($sformatf("abort in REQUEST: cut_req_o fell %0d cycles after the start, 5 expected",
                    mon_req_fall - start_cycle));
  sys.normal();

  // Abort in CHECK: no request
  program_pr(s, mask);
  @(negedge clk);
  abort_abs = cycle + 1;
  note_start();
  start = 1'b1;
  start_cycle = cycle;
  @(negedge clk);
  start = 1'b0;
  wait_done();
  abort_abs = -1;
  check_end(outcome_none(RES_ABORTED), "abort in CHECK");
  if (mon_requests != requests_at_start || mon_done != start_cycle + 2)
    error($sformatf("abort in CHECK: %0d requests, done_o rose %0d cycles after the start, 0 and 2 expected",
                    mon_requests - requests_at_start, mon_done - start_cycle));

  // Abort in RELEASE while the acknowledge is still high: ignored
  program_pr(s, mask);
  sys.normal(1, 4, 6, 6);
  start_by_pin();
  while (mon_grants == grants_at_start) @(negedge clk);
  abort_abs = mon_c0 + model.session_cycles() + 2;
  wait_done();
  sys.normal();
  if (mon_done <= abort_abs + 1) error("abort in RELEASE: the session ended before the abort");
  abort_abs = -1;
  check_end(outcome_pass(), "abort in RELEASE");

  // Abort in IDLE: nothing happens
  abort_hold = 1'b1;
  wait_cycles(5);
  abort_hold = 1'b0;
  checks++;
  if (mon_ends != 0 && done !== 1'b1) error("abort in IDLE changed done_o");
  host.check(reg_at(OBL_REG_STATUS), 32'h0000_0106, '1, "STATUS after an abort in IDLE");

  // Every phase of the core's session
  names = '{"SETTLE", "load", "first DEAD_PRE cycle", "first capture", "second capture",
            "DEAD_POST", "final unload", "STOP", "RESET", "RESET with test_mode_o low"};
  cases = '{1, model.load_start(1) + 7, model.load_start(2) + s.shift_len,
            model.first_capture(3), model.first_capture(3) + 1, model.last_capture(4) + 1,
            model.load_start(s.patterns) + 9, loop_end + 1, loop_end + s.dead_pre + 2,
            loop_end + s.dead_pre + s.reset_cycles + 1};
  foreach (cases[i]) begin
    abort_case($sformatf("abort in %0s, session cycle %0d, %0s", names[i], cases[i],
                         i % 2 ? "CTRL.ABORT" : "abort_i"), s, mask, cases[i], i % 2);
  end
endtask

// LDR-4: unknown sources masked by the rule pass, left unmasked fail
task automatic test_ldr4();
  /* verilator no_inline_task */
  bit rule[];
  bit sources[];
  bit none[];
  obl_session_t s;
  obl_outcome_t exp;
  obl_outcome_t seen;
  logic [31:0] status;
  int unsigned unknown_checkpoints;
  power_up();
  setup_core(core_of(81, 3));
  netlist.rule_chains(2, rule);
  netlist.rule_chains(1, sources);
  no_mask(none);
  s = base_session(16, 4);
  s.capture = 2;
  begin
    int unsigned count = 0;
    int unsigned source_count = 0;
    foreach (rule[c]) count += rule[c];
    foreach (sources[c]) source_count += sources[c];
    progress($sformatf("3 unknown sources on %0d chains, the rule at CAPTURE 2 masks %0d chains",
                       source_count, count));
  end

  // Masked by the rule, several sessions
  for (int unsigned n = 0; n < 3; n++) begin
    s.seed = random_seed();
    program_pr(s, rule);
    foreach (model.sig_unknown[j])
      if (model.sig_unknown[j]) error($sformatf("the rule leaves an unknown bit in checkpoint %0d", j));
    start_session(n[0]);
    wait_done();
    check_pass($sformatf("rule mask, session %0d", n));
  end

  // Only the sources' own chains masked, then nothing masked
  for (int unsigned n = 0; n < 2; n++) begin
    s.seed = random_seed();
    if (n == 0) program_pr(s, sources);
    else program_pr(s, none);
    unknown_checkpoints = 0;
    foreach (model.sig_unknown[j]) unknown_checkpoints += model.sig_unknown[j];
    if (unknown_checkpoints == 0)
      error("the model sees no unknown bit in a session that leaves chains unmasked");
    start_by_ctrl();
    wait_done();
    read_outcome(seen, status);
    checks++;
    if (seen.result != RES_FAILED || seen.compared != model.checkpoints() || seen.failed == 0 ||
        !model.sig_unknown[seen.first])
      error($sformatf("%0s: %0s, FAILED with a failing checkpoint among the %0d with unknown bits expected",
                      n == 0 ? "sources masked" : "nothing masked", outcome_text(seen),
                      unknown_checkpoints));
    exp = seen;
    exp.result = RES_FAILED;
    exp.cycles = model.session_cycles();
    exp.applied = s.patterns;
    exp.compared = model.checkpoints();
    check_end(exp, n == 0 ? "CAPTURE 2, only the sources' chains masked" : "CAPTURE 2, nothing masked");
    check_loads("unmasked", s.patterns);
  end
endtask

// LDR-5: a late acknowledge after a timeout, a new start at once
task automatic test_ldr5();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(91));
  no_mask(mask);
  s = base_session(4, 1);
  s.ack_timeout = 8;
  program_pr(s, mask);
  for (int unsigned late = 8; late <= 16; late++) begin
    longint request;
    longint restart;
    sys.normal(1, 1, 1, 1);
    sys.late(late);
    start_by_pin();

    // Start again by start_i in the cycle done_o rises, before the late acknowledge is gone
    while (done !== 1'b1) @(negedge clk);
    restart = cycle;
    request = mon_req_rise;
    checks++;
    if (request != start_cycle + 2 || mon_req_fall != request + s.ack_timeout ||
        mon_grants != grants_at_start || restart != mon_req_fall + 1 + 2 * (late == s.ack_timeout))
      error($sformatf("late %0d: request from cycle %0d to %0d after the start, done_o in %0d, 2, %0d and %0d expected",
                      late, request - start_cycle, mon_req_fall - start_cycle, restart - start_cycle,
                      2 + s.ack_timeout, 3 + s.ack_timeout + 2 * (late == s.ack_timeout)));
    sessions_expected++;
    irq_status_shadow[RES_ACK_TIMEOUT-1] = 1'b1;
    note_start();
    start = 1'b1;
    start_cycle = cycle;
    sys.normal(1, 1, 1, 1);
    @(negedge clk);
    start = 1'b0;
    host.align();
    wait_done();
    progress($sformatf("late acknowledge %0d cycles after the first request, %0d after the new one rose",
                       late, request + longint'(late) - mon_req_rise));
    check_end(outcome_pass(), $sformatf("start at once after the timeout, late %0d", late));
    check_loads("after the late acknowledge", s.patterns);
    check_wave("after the late acknowledge");
    if (mon_req_rise < start_cycle + 2) error("the new request rose before REQUEST");
  end
  progress($sformatf("%0d late acknowledges given after a withdrawal, %0d to a standing request",
                     sys.late_grants, sys.grants));
  if (sys.late_grants == 0) error("no acknowledge came after a withdrawn request");
endtask

// Block reset in every phase
task automatic test_resets();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  longint loop_end;
  longint cases[$];
  string names[$];
  power_up();
  setup_core(core_of(101));
  no_mask(mask);
  s = base_session(4, 2);
  model_session(s, mask);
  loop_end = model.loop_end();
  names = '{"CHECK", "REQUEST", "SETTLE", "load", "gap", "capture", "final unload", "STOP", "RESET",
            "RELEASE", "the cycle done_o rises"};
  cases = '{-1, -2, 2, model.load_start(1) + 3, model.first_capture(1) - 1, model.first_capture(2),
            loop_end - 4, loop_end + 1, loop_end + s.dead_pre + 3, -3, -4};
  foreach (cases[i]) begin
    int unsigned requests;
    program_pr(s, mask);
    if (cases[i] == -2) sys.normal(8, 8);
    if (cases[i] == -3) sys.normal(1, 4, 6, 6);
    if (cases[i] == -4) sys.normal(1, 4, 0, 0);
    start_by_pin();
    case (cases[i])
      -1: ;
      -2: wait_cycle(start_cycle + 4);

      // Second RELEASE cycle, the acknowledge still high
      -3: begin
        while (!(mon_grants > grants_at_start && cut_req === 1'b0)) @(negedge clk);
        @(negedge clk);
      end
      -4: while (done !== 1'b1) @(negedge clk);
      default: wait_session_cycle(cases[i]);
    endcase
    requests = mon_requests;
    reset_now();
    sys.normal();
    wait_cycles(4);
    checks++;
    if (done !== 1'b0 || pass !== 1'b0 || cut_req !== 1'b0)
      error($sformatf("reset in %0s: done_o %b pass_o %b cut_req_o %b after the reset", names[i], done,
                      pass, cut_req));
    host.check(reg_at(OBL_REG_STATUS), 32'h0, '1, "STATUS after a block reset");
    host.check(reg_at(OBL_REG_CFG), cfg_word(default_session()), '1, "CFG after a block reset");
    host.check(reg_at(OBL_REG_PATTERNS), 32'd256, '1, "PATTERNS after a block reset");
    host.check(reg_at(OBL_REG_CYCLES), 32'h0, '1, "CYCLES after a block reset");
    host.check(reg_at(OBL_REG_SESSIONS), 32'h0, '1, "SESSIONS after a block reset");
    if (mon_requests != requests) error($sformatf("reset in %0s: a request after the reset", names[i]));
    progress($sformatf("block reset in %0s", names[i]));
  end
  run_pr("session after the resets", s, mask);
endtask

// Acknowledge dropped in every phase of the core's session
task automatic test_drops();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  longint loop_end;
  longint cases[$];
  string names[$];
  power_up();
  setup_core(core_of(111));
  no_mask(mask);
  s = base_session(4, 2);
  s.reset_cycles = 5;
  model_session(s, mask);
  loop_end = model.loop_end();
  names = '{"SETTLE", "load", "gap", "capture", "final unload", "last final unload cycle", "STOP",
            "RESET", "RESET with test_mode_o low", "last RESET cycle"};
  cases = '{0, model.load_start(1) + 5, model.first_capture(1) - 1, model.first_capture(2),
            loop_end - 6, loop_end - 1, loop_end, loop_end + s.dead_pre + 1,
            loop_end + s.dead_pre + s.reset_cycles + 2, model.session_cycles() - 1};
  foreach (cases[i]) begin
    obl_outcome_t exp;
    string what = $sformatf("acknowledge dropped in %0s, session cycle %0d", names[i], cases[i]);
    program_pr(s, mask);
    sys.drop(cases[i]);
    start_session(i[0]);
    wait_done();
    sys.normal();
    exp = outcome_lost(cases[i]);
    check_end(exp, what);
    check_loads(what, loads_by(cases[i]));
    check_wave(what, cases[i] < loop_end ? cases[i] + 1 : loop_end);
  end
endtask

function automatic obl_vec_t misr_advance(obl_vec_t value, int unsigned steps);
  for (int unsigned n = 0; n < steps; n++) value = misr_step(MISR_W, value, '0);
  return value;
endfunction

// Tell whether a failing first checkpoint is the golden signature plus a MISR value left over
// from the session before, advanced over the loads
function automatic void explain_leftover(obl_vec_t leftover);
  if (last_seen.failed == 0 || last_seen.first != 0) return;
  for (int unsigned loads = 0; loads <= model.cfg.interval + 1; loads++) begin
    obl_vec_t guess = (model.sig[0] ^ misr_advance(leftover, loads * model.cfg.shift_len)) &
        width_mask(MISR_W);
    if (guess == (last_seen.fail_sig & width_mask(MISR_W))) begin
      progress($sformatf("FAIL_SIG is the model's checkpoint 0 plus the last MISR value of the aborted session advanced over %0d loads: the MISR was not cleared at the start of the loop",
                         loads));
      return;
    end
  end
  progress("FAIL_SIG does not match a MISR value left over from the session before");
endfunction

// Causes that meet in one cycle, and aborts at the end of a session
task automatic test_meets();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_outcome_t exp;
  longint loop_end;
  longint at;
  power_up();
  setup_core(core_of(121));
  no_mask(mask);
  s = base_session(6, 2);
  model_session(s, mask);
  loop_end = model.loop_end();

  // Abort in the last cycle of the final unload: same cycles, no last compare
  abort_case("abort in the last cycle of the final unload", s, mask, loop_end - 1, 1'b0);
  abort_case("abort in the first STOP cycle", s, mask, loop_end, 1'b0);
  explain_leftover(model.sig[model.checkpoints()-1]);
  abort_case("CTRL.ABORT in the last cycle of the final unload", s, mask, loop_end - 1, 1'b1);

  // Abort and a lost acknowledge in one cycle
  at = model.load_start(2) + 4;
  program_pr(s, mask);
  abort_session = at;
  sys.drop(at);
  start_by_pin();
  wait_done();
  abort_session = -1;
  sys.normal();
  check_end(outcome_lost(at), "abort and a lost acknowledge in one cycle");
  check_wave("abort and a lost acknowledge in one cycle", at + 1);

  // Lost after an abort: ACK_LOST, no core reset
  program_pr(s, mask);
  abort_session = at;
  sys.drop(at + 1);
  start_by_pin();
  wait_done();
  abort_session = -1;
  sys.normal();
  check_end(outcome_lost(at + 1, at), "acknowledge lost in the STOP after an abort");
  check_wave("acknowledge lost in the STOP after an abort", at + 1);

  // Abort and the acknowledge in one REQUEST cycle: the abort wins
  program_pr(s, mask);
  sys.normal(3, 3, 2, 2);
  @(negedge clk);
  abort_abs = cycle + 5;
  note_start();
  start = 1'b1;
  start_cycle = cycle;
  @(negedge clk);
  start = 1'b0;
  wait_done();
  abort_abs = -1;
  check_end(outcome_none(RES_ABORTED), "abort and the acknowledge in one REQUEST cycle");
  if (mon_grants != grants_at_start) error("the acknowledge won over an abort in REQUEST");

  // ACK_TIMEOUT reached in the cycle of the acknowledge: the acknowledge wins
  s.ack_timeout = 4;
  program_pr(s, mask);
  sys.normal(3, 3);
  start_by_pin();
  wait_done();
  check_pass("acknowledge in the ACK_TIMEOUT-th REQUEST cycle");
  sys.normal(4, 4);
  start_by_ctrl();
  wait_done();
  check_end(outcome_none(RES_ACK_TIMEOUT), "acknowledge one cycle after ACK_TIMEOUT");
  if (mon_req_fall != mon_req_rise + 4)
    error($sformatf("ACK_TIMEOUT 4: request withdrawn %0d cycles after it rose, 4 expected",
                    mon_req_fall - mon_req_rise));
  sys.normal();
  s.ack_timeout = 1024;

  // A failing checkpoint's stop and an abort in one cycle: ABORTED, the compare stands
  begin
    obl_fault_t fault;
    int first = -1;
    s = base_session(8, 2);
    s.stop_on_fail = 1'b1;
    model_session(s, mask);
    model.run(netlist);
    for (int unsigned tries = 0; tries < 400 && !(first >= 0 && first + 1 < int'(model.checkpoints()));
         tries++) begin
      fault = netlist.fault_at($urandom % netlist.num_faults());
      first = model.fault_checkpoint(fault);
    end
    if (first < 0 || first + 1 >= int'(model.checkpoints())) error("no fault fails before the last checkpoint");
    else begin
      exp = model.fault_outcome(fault);
      at = model.checkpoint_end(first) + 3;
      exp.result = RES_ABORTED;
      write_session(s);
      write_mask(mask);
      write_sigs(model.sig);
      u_core.set_fault(fault);
      abort_session = at;
      start_by_pin();
      wait_done();
      abort_session = -1;
      u_core.clear_fault();
      check_end(exp, "a failing checkpoint's stop and an abort in one cycle");
    end
  end
endtask

// Starts: both kinds in one cycle, starts while a session runs and at its end, configuration
// writes around the start
task automatic test_starts();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  obl_session_t bad;
  int unsigned requests;
  power_up();
  setup_core(core_of(131));
  no_mask(mask);
  s = base_session(4, 2);

  // start_i rise in the cycle of the CTRL.START strobe: one session
  program_pr(s, mask);
  note_start();
  fork
    host.write(reg_at(OBL_REG_CTRL), 32'h1);
    begin
      @(posedge clk iff (apb.psel && apb.penable && apb.pready === 1'b1));
      @(negedge clk);
      start = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
    end
  join
  host.align();
  wait_done();
  check_pass("start_i and CTRL.START in one cycle");

  // Starts in LOOP are ignored
  requests = mon_requests;
  start_by_ctrl();
  wait_session_cycle(model.load_start(1) + 3);
  start = 1'b1;
  @(negedge clk);
  start = 1'b0;
  host.align();
  host.write(reg_at(OBL_REG_CTRL), 32'h1);
  start_cycle = mon_req_rise - 2;
  wait_done();
  check_end(outcome_pass(), "start_i and CTRL.START in LOOP");
  wait_cycles(20);
  if (mon_requests != requests + 1 || done !== 1'b1) error("a start in LOOP was taken");

  // start_i rising in the cycle the session ends is ignored, the next cycle starts
  sys.normal(1, 4, 0, 0);
  start_by_pin();
  wait_session_cycle(model.session_cycles() - 1);
  @(negedge clk);
  start = 1'b1;
  wait_cycles(10);
  start = 1'b0;
  check_end(outcome_pass(), "start_i rising in the session's last cycle");
  if (mon_requests != requests_at_start + 1)
    error($sformatf("start_i rose in session cycle %0d, the last RELEASE cycle, done_o rose in %0d: the start was taken",
                    model.session_cycles(), mon_done - mon_c0));

  // start_i rising in the cycle done_o rises starts the next session
  start_by_pin();
  wait_session_cycle(model.session_cycles() - 1);
  @(negedge clk);
  @(negedge clk);
  note_start();
  start = 1'b1;
  start_cycle = cycle;
  @(negedge clk);
  start = 1'b0;
  host.align();
  sessions_expected++;
  if (mon_done != start_cycle) error($sformatf("done_o rose %0d cycles after the last RELEASE cycle, 1 expected",
                                              mon_done - (start_cycle - 1)));
  wait_done();
  check_pass("start_i rising in the cycle done_o rises");
  sys.normal();

  // Configuration write completing in the start cycle is used
  bad = s;
  bad.shift_len = 0;
  write_session(bad);
  write_session(s);
  host.write(reg_at(OBL_REG_SHIFT_LEN), 32'h0);
  note_start();
  fork
    host.write(reg_at(OBL_REG_SHIFT_LEN), 32'(s.shift_len));
    begin
      @(posedge clk iff (apb.psel && apb.penable));
      @(negedge clk);
      start = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
    end
  join
  host.align();
  cfg_now = held(s);
  wait_done();
  check_pass("SHIFT_LEN written in the start cycle");

  // Configuration write completing in CHECK: PSLVERR, the session runs on the old value
  note_start();
  fork
    host.write(reg_at(OBL_REG_SHIFT_LEN), 32'h0, 1'b1);
    begin
      @(negedge clk iff (apb.psel && !apb.penable));
      start = 1'b1;
      start_cycle = cycle;
      @(negedge clk);
      start = 1'b0;
    end
  join
  host.align();
  wait_done();
  check_pass("SHIFT_LEN written in CHECK");
  host.check(reg_at(OBL_REG_SHIFT_LEN), 32'(s.shift_len), '1, "SHIFT_LEN after a write in CHECK");
endtask

// Configuration writes in mid-session get PSLVERR and change nothing
task automatic test_cfg_mid();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  logic [31:0] prior[$];
  logic [15:0] addresses[$];
  power_up();
  setup_core(core_of(141));
  no_mask(mask);
  s = base_session(8, 2);
  s.stream_timeout = 77;
  program_pr(s, mask);
  addresses = '{reg_at(OBL_REG_CFG), reg_at(OBL_REG_SHIFT_LEN), reg_at(OBL_REG_PATTERNS),
                reg_at(OBL_REG_INTERVAL), reg_at(OBL_REG_TIMING), reg_at(OBL_REG_STREAM_TIMEOUT),
                reg_at(OBL_REG_SEED), reg_at(OBL_REG_MASK), reg_at(OBL_REG_EXP_SIG),
                reg_at(OBL_REG_EXP_SIG, 4 * NUM_SIGS - 4)};
  foreach (addresses[i]) begin
    logic [31:0] data;
    host.read(addresses[i], data);
    prior.push_back(data);
  end

  // Writes in LOOP, then in RELEASE with the acknowledge held
  sys.normal(1, 4, 16, 16);
  start_by_ctrl();
  wait_session_cycle(model.load_start(2));
  foreach (addresses[i]) host.write(addresses[i], ~prior[i], 1'b1);
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
  host.check(reg_at(OBL_REG_STATUS), 32'h0000_0041, '1, "STATUS in LOOP");
  while (!(cut_req === 1'b0 && mon_c0 >= 0 && cycle > mon_c0 + model.session_cycles() + 1))
    @(negedge clk);
  host.align();
  host.write(reg_at(OBL_REG_CFG), 32'h1, 1'b1);
  host.write(reg_at(OBL_REG_MASK), 32'hFFFF_FFFF, 1'b1);
  host.check(reg_at(OBL_REG_STATUS), 32'h0000_0071, '1, "STATUS in RELEASE");
  wait_done();
  sys.normal();
  check_pass("configuration writes in LOOP and RELEASE");
  foreach (addresses[i]) host.check(addresses[i], prior[i], '1, "register after a write in a session");

  // The same registers write after the session ends
  host.write(reg_at(OBL_REG_STREAM_TIMEOUT), 32'h0000_1234);
  host.check(reg_at(OBL_REG_STREAM_TIMEOUT), 32'h0000_1234, '1, "STREAM_TIMEOUT written in IDLE");
endtask

// Stream words offered before a session are not taken
task automatic test_stream_early();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(151));
  no_mask(mask);
  s = base_session(6, 2);
  program_det(s, 1'b0, mask);
  src.clear();
  queue_records(1'b0);
  wait_cycles(60);
  checks++;
  if (src.words_taken() != 0) error($sformatf("%0d words taken before the session", src.words_taken()));
  start_by_ctrl();
  wait_done();
  check_pass("words offered before the session");

  // A pseudo-random session takes no word
  src.clear();
  src.junk = 1'b1;
  s = base_session(4, 2);
  run_pr("pseudo-random session with words offered", s, mask, 1'b1);
  checks++;
  if (src.words_taken() != 0) error($sformatf("a pseudo-random session took %0d words", src.words_taken()));
  src.clear();
endtask

// A step starved past STREAM_TIMEOUT ends the session in the specified cycle
task automatic starve_case(string what, obl_session_t s, int unsigned record, int unsigned data_words,
                           bit from_header);
                             /* verilator no_inline_task */
  bit mask[];
  int unsigned limit = 0;
  int unsigned step;
  longint starve_at;
  longint at;
  obl_outcome_t exp;
  no_mask(mask);
  program_det(s, 1'b0, mask);
  for (int unsigned k = 0; k < record; k++) limit += model.record_words(1'b0);
  if (from_header) begin
    limit += 1 + data_words;
    step = data_words * 32 / NUM_INPUTS;
  end else step = 0;
  starve_at = longint'(s.settle) + longint'(record) * model.period() + longint'(step) * s.shift_div;
  at = starve_at - 1 + s.stream_timeout - 1;
  src.clear();
  queue_records(1'b1);
  src.limit = limit;
  start_by_pin();
  wait_done();
  exp = outcome_stopped(RES_STREAM_ERROR, at);
  exp.compared = 0;
  for (int unsigned j = 0; j < model.checkpoints(); j++)
    if (model.checkpoint_end(j) < starve_at && model.checkpoint_end(j) + 2 <= at) exp.compared++;
  exp.applied = record;
  progress($sformatf("%0s: step %0d of pattern %0d is issued in session cycle %0d and starves",
                     what, step, record, starve_at - 1));
  check_end(exp, what);
  check_loads(what, record);
  check_wave(what, at + 1, starve_at, at + 1 - starve_at);
  if (src.taken.size() != 0 && src.taken[$].cycle > mon_c0 + at)
    error($sformatf("%0s: a word taken after the stream error", what));
endtask

task automatic test_starve();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(161));
  no_mask(mask);
  s = base_session(8, 2);
  s.init_steps = 2;
  s.stream_timeout = 20;
  starve_case("source stops in the data of record 3", s, 3, 2, 1'b1);
  starve_case("source stops before the header of record 5", s, 5, 0, 1'b0);
  s.stream_timeout = 1;
  starve_case("STREAM_TIMEOUT 1, source stops after the header of record 2", s, 2, 0, 1'b1);

  // STREAM_TIMEOUT 0 waits for ever, an abort ends the session
  s.stream_timeout = 0;
  program_det(s, 1'b0, mask);
  src.clear();
  queue_records(1'b1);
  src.limit = 2 * model.record_words(1'b0) + 3;
  start_by_ctrl();
  wait_cycles(3000);
  checks++;
  if (done !== 1'b0 || cut_req !== 1'b1) error("STREAM_TIMEOUT 0: the starved session ended");
  begin
    longint at = session_cycle + 1;
    longint starve_at = longint'(s.settle) + 2 * model.period() + longint'(2 * 32 / NUM_INPUTS) *
        s.shift_div;
    obl_outcome_t exp = outcome_none(RES_ABORTED);
    abort_session = at;
    wait_done();
    abort_session = -1;
    exp.cycles = model.abort_cycles(at);
    exp.applied = 2;
    for (int unsigned j = 0; j < model.checkpoints(); j++)
      if (model.checkpoint_end(j) < starve_at) exp.compared++;
    check_end(exp, "STREAM_TIMEOUT 0, aborted while starved");
    check_wave("STREAM_TIMEOUT 0, aborted while starved", at + 1, starve_at, at + 1 - starve_at);
  end

  // A slow source within the limit loses nothing
  s.stream_timeout = 200;
  program_det(s, 1'b1, mask);
  src.clear();
  queue_records(1'b0);
  src.stall_pm = 800;
  start_by_pin();
  wait_done();
  begin
    obl_outcome_t exp = outcome_pass();
    longint measured = mon_release - mon_c0;
    progress($sformatf("slow source: %0d cycles of waits", measured - exp.cycles));
    if (measured <= exp.cycles) error("slow source: no step waited");
    exp.cycles = measured;
    check_end(exp, "slow source within STREAM_TIMEOUT");
    check_loads("slow source", s.patterns);
  end
  src.clear();
endtask

// Header mismatches and a short record
task automatic header_case(string what, obl_session_t s, int unsigned record, int unsigned kind);
  /* verilator no_inline_task */
  bit mask[];
  int unsigned position = 0;
  longint take = -1;
  longint at;
  obl_outcome_t exp;
  no_mask(mask);
  program_det(s, 1'b0, mask);
  src.clear();
  for (int unsigned k = 0; k < s.patterns; k++) begin
    logic [31:0] words[$];
    model.record(k, words);
    if (k == record) begin
      case (kind)
        0: words[0][31:24] = 8'hB2;
        1: words[0][17] = 1'b1;
        2: words[0][15:0] = words[0][15:0] + 16'd1;
        default: begin
          void'(words.pop_back());
          if (words[$][31:24] == 8'hB1) words[$][31:24] = 8'h00;
        end
      endcase
    end
    if (k < record || (k == record && kind == 3)) position += words.size();
    if (k == record + 1 && kind == 3 && words[1][31:24] == 8'hB1) words[1][31:24] = 8'h3C;
    if (k == 0) src.push_record(k, words, obm_lbist_stream_src::REL_REQUEST);
    else src.push_record(k, words, obm_lbist_stream_src::REL_SESSION, model.load_start(k - 1));
  end

  // The word parsed as the bad header: its take is the cause, one cycle later
  if (kind == 3) position += 1;
  start_by_ctrl();
  wait_done();
  if (src.taken.size() > position) take = src.taken[position].cycle;
  else error($sformatf("%0s: the bad header was never taken", what));
  at = take + 1 - mon_c0;
  progress($sformatf("%0s: bad header taken in cycle %0d after the start", what, take - start_cycle));
  if (take + 1 >= mon_c0 && mon_grants == grants_at_start + 1) begin
    exp = outcome_stopped(RES_STREAM_ERROR, at);
    check_end(exp, what);
    check_loads(what, loads_by(at));
    check_wave(what, at + 1);
  end else begin
    check_end(outcome_none(RES_STREAM_ERROR), what);
    if (mon_req_fall != take + 2)
      error($sformatf("%0s: request withdrawn %0d cycles after the take, 2 expected", what,
                      mon_req_fall - take));
  end
  if (src.taken.size() > position + 1 && src.taken[$].cycle > take + 1)
    error($sformatf("%0s: words taken after the stream error", what));
endtask

task automatic test_header();
  /* verilator no_inline_task */
  obl_session_t s;
  power_up();
  setup_core(core_of(171));
  s = base_session(8, 2);
  s.stream_timeout = 0;
  header_case("wrong marker in record 2", s, 2, 0);
  header_case("reserved bit 17 set in record 3", s, 3, 1);
  header_case("wrong pattern number in record 5", s, 5, 2);
  header_case("record 1 one word short", s, 1, 3);

  // Record 0 wrong while the request waits
  sys.silent = 1'b1;
  s.ack_timeout = 0;
  header_case("wrong marker in record 0, no acknowledge", s, 0, 0);
  sys.normal();
  src.clear();
endtask

// An APB transfer in the first cycle after a block reset
task automatic test_apb_first();
  /* verilator no_inline_task */
  logic [31:0] data;
  power_up();
  host.read(reg_at(OBL_REG_ID), data);
  checks++;
  if (data !== OBL_ID) error($sformatf("ID read in the first cycle after reset: %08h", data));
  block_reset();
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h55);
  irq_enable_shadow = 7'h55;
  host.check(reg_at(OBL_REG_IRQ_ENABLE), 32'h55, '1, "IRQ_ENABLE written in the first cycle");
  block_reset(1);
  host.write(reg_at(OBL_REG_PATTERNS), 32'd9);
  host.check(reg_at(OBL_REG_PATTERNS), 32'd9, '1, "PATTERNS written in the first cycle after a one-cycle reset");
  block_reset();
  host.check(reg_at(OBL_REG_PATTERNS), 32'd256, '1, "PATTERNS after a block reset");
endtask

// Every rule of the configuration check gives CONFIG_ERROR; the limits themselves pass CHECK
task automatic cfg_case(string what, obl_session_t s, bit accepted);
  /* verilator no_inline_task */
  write_session(s);
  if (!accepted) begin
    start_by_pin();
    wait_done();
    check_end(outcome_none(RES_CONFIG_ERROR), what);
    if (mon_done != start_cycle + 2)
      error($sformatf("%0s: done_o rose %0d cycles after the start, 2 expected", what,
                      mon_done - start_cycle));
  end else begin
    sys.silent = 1'b1;
    @(negedge clk);
    abort_abs = cycle + 4;
    note_start();
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    wait_done();
    abort_abs = -1;
    sys.normal();
    check_end(outcome_none(RES_ABORTED), what);
    if (mon_requests != requests_at_start + 1) error($sformatf("%0s: no request", what));
  end
endtask

task automatic test_cfg_check();
  /* verilator no_inline_task */
  obl_session_t good;
  obl_session_t s;
  power_up();
  setup_core(core_of(181));
  good = base_session(4, 2);
  good.ack_timeout = 0;

  s = good; s.shift_len = 0;                cfg_case("SHIFT_LEN 0", s, 0);
  s = good; s.shift_len = MAX_SHIFT + 1;    cfg_case("SHIFT_LEN above MAX_SHIFT", s, 0);
  s = good; s.shift_len = MAX_SHIFT;        cfg_case("SHIFT_LEN at MAX_SHIFT", s, 1);
  s = good; s.patterns = 0;                 cfg_case("PATTERNS 0", s, 0);
  s = good; s.interval = 1 << 24;
  s.patterns = (1 << 24) + 1;               cfg_case("PATTERNS above 2^24", s, 0);
  s.patterns = 1 << 24;                     cfg_case("PATTERNS at 2^24", s, 1);
  s = good; s.interval = 0;                 cfg_case("INTERVAL 0", s, 0);
  s = good; s.interval = 3;
  s.patterns = 3 * NUM_SIGS + 1;            cfg_case("more checkpoints than signatures", s, 0);
  s.patterns = 3 * NUM_SIGS;                cfg_case("as many checkpoints as signatures", s, 1);
  s = good; s.capture = 0;                  cfg_case("CAPTURE 0", s, 0);
  s = good; s.capture = 5;                  cfg_case("CAPTURE 5", s, 0);
  s = good; s.capture = 7;                  cfg_case("CAPTURE 7", s, 0);
  s = good; s.capture = 4;                  cfg_case("CAPTURE 4", s, 1);
  s = good; s.dead_pre = 0;                 cfg_case("DEAD_PRE 0", s, 0);
  s = good; s.dead_post = 0;                cfg_case("DEAD_POST 0", s, 0);
  s = good; s.shift_div = 0;                cfg_case("SHIFT_DIV 0", s, 0);
  s = good; s.shift_div = 17;               cfg_case("SHIFT_DIV 17", s, 0);
  s = good; s.shift_div = 31;               cfg_case("SHIFT_DIV 31", s, 0);
  s = good; s.shift_div = 16;               cfg_case("SHIFT_DIV 16", s, 1);
  s = good; s.reset_cycles = 0;             cfg_case("RESET_CYCLES 0", s, 0);
  s = good; s.dead_post = 5; s.settle = 4;  cfg_case("SETTLE below DEAD_POST", s, 0);
  s.settle = 5;                             cfg_case("SETTLE at DEAD_POST", s, 1);
  s = good; s.seed = '0;                    cfg_case("pseudo-random with SEED 0", s, 0);
  s = good; s.seed = '0; s.mode = 1'b1;     cfg_case("deterministic with SEED 0", s, DET_EN);
  s = good; s.mode = 1'b1;                  cfg_case("deterministic mode", s, DET_EN);
  s = good; s.capture = 0; s.shift_len = 0; s.reset_cycles = 0;
  cfg_case("three rules broken at once", s, 0);
endtask

// Register reset values and access rules
task automatic test_regs();
  /* verilator no_inline_task */
  logic [31:0] data;
  logic [31:0] caps0;
  logic [31:0] caps1;
  logic [15:0] holes[$];
  power_up();
  caps0 = 32'(NUM_CHAINS & 32'h3FF) | (32'(DET_EN) << 15) | (32'(NUM_INPUTS) << 16) |
      (32'(NUM_SIGS) << 24);
  caps1 = 32'(MAX_SHIFT) | (32'(RING_W) << 16) | (32'(MISR_W & 32'hFF) << 24);

  // Reset values
  host.check(reg_at(OBL_REG_ID), OBL_ID, '1, "ID");
  host.check(reg_at(OBL_REG_CAPS0), caps0, '1, "CAPS0");
  host.check(reg_at(OBL_REG_CAPS1), caps1, '1, "CAPS1");
  host.check(reg_at(OBL_REG_CTRL), 32'h0, '1, "CTRL");
  host.check(reg_at(OBL_REG_STATUS), 32'h0, '1, "STATUS");
  host.check(reg_at(OBL_REG_CFG), cfg_word(default_session()), '1, "CFG");
  host.check(reg_at(OBL_REG_SHIFT_LEN), 32'd64, '1, "SHIFT_LEN");
  host.check(reg_at(OBL_REG_PATTERNS), 32'd256, '1, "PATTERNS");
  host.check(reg_at(OBL_REG_INTERVAL), 32'd64, '1, "INTERVAL");
  host.check(reg_at(OBL_REG_TIMING), {16'd1024, 8'd8, 8'd8}, '1, "TIMING");
  host.check(reg_at(OBL_REG_STREAM_TIMEOUT), 32'd1024, '1, "STREAM_TIMEOUT");
  host.check(reg_at(OBL_REG_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS");
  host.check(reg_at(OBL_REG_IRQ_ENABLE), 32'h0, '1, "IRQ_ENABLE");
  host.check(reg_at(OBL_REG_APPLIED), 32'h0, '1, "APPLIED");
  host.check(reg_at(OBL_REG_CYCLES), 32'h0, '1, "CYCLES");
  host.check(reg_at(OBL_REG_CHECKPOINTS), 32'h0, '1, "CHECKPOINTS");
  host.check(reg_at(OBL_REG_SESSIONS), 32'h0, '1, "SESSIONS");
  host.check(reg_at(OBL_REG_FAILS), 32'h0, '1, "FAILS");
  host.check(reg_at(OBL_REG_ABORTS), 32'h0, '1, "ABORTS");
  for (int unsigned w = 0; w < SEED_WORDS; w++)
    host.check(reg_at(OBL_REG_SEED, w), OBL_DEFAULT_SEED[32*w+:32], '1, $sformatf("SEED word %0d", w));
  for (int unsigned w = 0; w < MISR_WORDS; w++)
    host.check(reg_at(OBL_REG_FAIL_SIG, w), 32'h0, '1, $sformatf("FAIL_SIG word %0d", w));
  for (int unsigned w = 0; w < MASK_WORDS; w++) begin
    logic [31:0] expected = BUILD_MASK[32*w+:32];
    for (int unsigned b = 0; b < 32; b++) if (32 * w + b >= NUM_CHAINS) expected[b] = 1'b0;
    host.check(reg_at(OBL_REG_MASK, w), expected, '1, $sformatf("MASK word %0d", w));
  end
  for (int unsigned j = 0; j < NUM_SIGS; j++)
    for (int unsigned w = 0; w < MISR_WORDS; w++)
      host.check(reg_at(OBL_REG_EXP_SIG, 4 * j + w), BUILD_SIGS[j][32*w+:32], '1,
                 $sformatf("EXP_SIG %0d word %0d", j, w));

  // Read-only registers ignore writes without an error
  begin
    logic [11:0] offsets[8] = '{OBL_REG_ID, OBL_REG_CAPS0, OBL_REG_CAPS1, OBL_REG_STATUS,
                                OBL_REG_APPLIED, OBL_REG_CYCLES, OBL_REG_CHECKPOINTS,
                                OBL_REG_FAIL_SIG};
    foreach (offsets[i]) begin
      logic [31:0] value;
      host.read(reg_at(offsets[i]), value);
      host.write(reg_at(offsets[i]), ~value);
      host.check(reg_at(offsets[i]), value, '1,
                 $sformatf("read-only register 0x%03h after a write", offsets[i]));
    end
  end

  // Unlisted bits read 0, fields keep their width
  host.write(reg_at(OBL_REG_CFG), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_CFG), 32'h0F1F_FF73, '1, "CFG written with ones");
  host.write(reg_at(OBL_REG_SHIFT_LEN), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_SHIFT_LEN), 32'h0000_1FFF, '1, "SHIFT_LEN written with ones");
  host.write(reg_at(OBL_REG_PATTERNS), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_PATTERNS), 32'h01FF_FFFF, '1, "PATTERNS written with ones");
  host.write(reg_at(OBL_REG_INTERVAL), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_INTERVAL), 32'h01FF_FFFF, '1, "INTERVAL written with ones");
  host.write(reg_at(OBL_REG_TIMING), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_TIMING), 32'hFFFF_FFFF, '1, "TIMING written with ones");
  host.write(reg_at(OBL_REG_STREAM_TIMEOUT), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_STREAM_TIMEOUT), 32'h0000_FFFF, '1, "STREAM_TIMEOUT written with ones");
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'hFFFF_FFFF);
  host.check(reg_at(OBL_REG_IRQ_ENABLE), 32'h0000_007F, '1, "IRQ_ENABLE written with ones");
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h0);
  for (int unsigned w = 0; w < MASK_WORDS; w++) begin
    logic [31:0] expected = '1;
    for (int unsigned b = 0; b < 32; b++) if (32 * w + b >= NUM_CHAINS) expected[b] = 1'b0;
    host.write(reg_at(OBL_REG_MASK, w), 32'hFFFF_FFFF);
    host.check(reg_at(OBL_REG_MASK, w), expected, '1, $sformatf("MASK word %0d written with ones", w));
  end

  // Byte strobes
  host.write(reg_at(OBL_REG_TIMING), 32'h0);
  host.write_strb(reg_at(OBL_REG_TIMING), 32'hA1B2_C3D4, 4'b0101, 3'b001);
  host.check(reg_at(OBL_REG_TIMING), 32'h00B2_00D4, '1, "TIMING after a write with strobes 0101");
  host.write_strb(reg_at(OBL_REG_TIMING), 32'hA1B2_C3D4, 4'b0000, 3'b001);
  host.check(reg_at(OBL_REG_TIMING), 32'h00B2_00D4, '1, "TIMING after a write without strobes");
  host.write_strb(reg_at(OBL_REG_SEED), 32'h1234_5678, 4'b1000, 3'b001);
  host.check(reg_at(OBL_REG_SEED), {8'h12, OBL_DEFAULT_SEED[23:0]}, '1, "SEED after a strobe 1000 write");

  // Unprivileged writes get PSLVERR and write nothing; unprivileged reads are fine
  host.write_strb(reg_at(OBL_REG_PATTERNS), 32'd5, 4'hF, 3'b000, 1'b1);
  host.write_strb(reg_at(OBL_REG_IRQ_ENABLE), 32'h7F, 4'hF, 3'b010, 1'b1);
  host.default_prot = 3'b000;
  host.check(reg_at(OBL_REG_PATTERNS), 32'h01FF_FFFF, '1, "PATTERNS after an unprivileged write");
  host.check(reg_at(OBL_REG_IRQ_ENABLE), 32'h0, '1, "IRQ_ENABLE after an unprivileged write");
  host.default_prot = 3'b001;
  begin
    obm_apb_result_t result;
    host.xfer(1'b1, reg_at(OBL_REG_CTRL), 32'h1, 4'hF, 3'b110, result);
    if (!result.slverr) error("unprivileged CTRL.START write without PSLVERR");
    wait_cycles(4);
    if (mon_requests != 0 || done !== 1'b0) error("an unprivileged CTRL.START started a session");
  end

  // CTRL acts only with PSTRB[0]
  host.write_strb(reg_at(OBL_REG_CTRL), 32'h0000_0101, 4'b1110, 3'b001);
  wait_cycles(4);
  host.check(reg_at(OBL_REG_STATUS), 32'h0, '1, "STATUS after CTRL.START without PSTRB[0]");

  // Holes: unaligned, gaps, words past the build's widths and counts
  holes = '{16'h001, 16'h002, 16'h003, 16'h04C, 16'h070, 16'h0FC, 16'hFFC, 16'h800};
  for (int unsigned w = SEED_WORDS; w < 4; w++) holes.push_back(reg_at(OBL_REG_SEED, w));
  for (int unsigned w = MISR_WORDS; w < 8; w++) holes.push_back(reg_at(OBL_REG_FAIL_SIG, w));
  for (int unsigned w = MASK_WORDS; w < 32 && reg_at(OBL_REG_MASK, w) < 16'h100; w++)
    holes.push_back(reg_at(OBL_REG_MASK, w));
  for (int unsigned w = MISR_WORDS; w < 4; w++) holes.push_back(reg_at(OBL_REG_EXP_SIG, w));
  if (NUM_SIGS < 16) holes.push_back(reg_at(OBL_REG_EXP_SIG, 4 * NUM_SIGS));
  holes.push_back(reg_at(OBL_REG_EXP_SIG, 4 * 16));
  holes.push_back(reg_at(OBL_REG_CFG) + 16'h1);
  foreach (holes[i]) begin
    host.read(holes[i], data, 1'b1);
    if (data !== 32'h0) error($sformatf("error read at 0x%03h returned %08h", holes[i], data));
    host.write(holes[i], 32'hFFFF_FFFF, 1'b1);
  end
  host.check(reg_at(OBL_REG_CFG), 32'h0F1F_FF73, '1, "CFG after an unaligned write");
  host.check(reg_at(OBL_REG_STATUS), 32'h0, '1, "STATUS after writes to holes");
  checks++;
endtask

// Interrupt line, W1C, a clear meeting a set
task automatic irq_session(obl_session_t s, bit mask[], int unsigned result, string what);
  /* verilator no_inline_task */
  obl_outcome_t exp;
  expected_result = int'(result);
  case (result)
    RES_PASSED: begin
      program_pr(s, mask);
      start_by_pin();
      wait_done();
      check_end(outcome_pass(), what);
    end
    RES_FAILED: begin
      obl_vec_t sigs[];
      program_pr(s, mask);
      sigs = model.sig;
      sigs[0] ^= 1;
      write_sigs(sigs);
      start_by_pin();
      wait_done();
      exp = model.outcome(model.sig, sigs);
      check_end(exp, what);
    end
    RES_ABORTED: begin
      program_pr(s, mask);
      abort_session = 3;
      start_by_pin();
      wait_done();
      abort_session = -1;
      check_end(outcome_stopped(RES_ABORTED, 3), what);
    end
    RES_CONFIG_ERROR: begin
      obl_session_t bad = s;
      bad.interval = 0;
      write_session(bad);
      start_by_pin();
      wait_done();
      check_end(outcome_none(RES_CONFIG_ERROR), what);
    end
    RES_ACK_TIMEOUT: begin
      obl_session_t quick = s;
      quick.ack_timeout = 3;
      write_session(quick);
      sys.silent = 1'b1;
      start_by_pin();
      wait_done();
      sys.normal();
      check_end(outcome_none(RES_ACK_TIMEOUT), what);
    end
    RES_ACK_LOST: begin
      program_pr(s, mask);
      sys.drop(5);
      start_by_pin();
      wait_done();
      sys.normal();
      check_end(outcome_lost(5), what);
    end
    default: begin
      obl_session_t det = s;
      det.mode = 1'b1;
      program_det(det, 1'b0, mask);
      src.clear();
      det.stream_timeout = 4;
      write_session(det);
      model.cfg.stream_timeout = 4;
      start_by_pin();
      wait_done();
      checks++;
      if (done !== 1'b1) error("starved session did not end");
      else begin
        // The first step is issued in the last SETTLE cycle and waits from there
        check_end(outcome_stopped(RES_STREAM_ERROR, longint'(s.settle) - 1 + 3), what);
      end
    end
  endcase
endtask

task automatic test_irq();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  int unsigned ends;
  power_up();
  setup_core(core_of(191));
  no_mask(mask);
  s = base_session(4, 2);
  irq_known = 1'b1;

  // Each result sets its own bit, enabled one by one
  for (int unsigned result = 1; result <= 7; result++) begin
    if (result == RES_STREAM_ERROR && !DET_EN) continue;
    host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'(1 << (result - 1)));
    irq_enable_shadow = 7'(1 << (result - 1));
    irq_session(s, mask, result, $sformatf("interrupt on %0s", result_name(result)));
    if (irq !== 1'b1) error($sformatf("irq_o low after %0s with its bit enabled", result_name(result)));
  end

  // Enable and W1C per bit, strobes respected
  host.write(reg_at(OBL_REG_IRQ_ENABLE), 32'h7F);
  irq_enable_shadow = 7'h7F;
  host.write_strb(reg_at(OBL_REG_IRQ_STATUS), 32'hFF, 4'b1110, 3'b001);
  host.check(reg_at(OBL_REG_IRQ_STATUS), 32'(irq_status_shadow), '1, "IRQ_STATUS after W1C without PSTRB[0]");
  for (int unsigned b = 0; b < 7; b++) begin
    if (!irq_status_shadow[b]) continue;
    host.write(reg_at(OBL_REG_IRQ_STATUS), 32'(1 << b));
    irq_status_shadow[b] = 1'b0;
    host.check(reg_at(OBL_REG_IRQ_STATUS), 32'(irq_status_shadow), '1, "IRQ_STATUS after W1C of one bit");
  end
  if (irq !== 1'b0) error("irq_o high with IRQ_STATUS clear");

  // W1C of bit 0 completing at the edge that sets it, the one ending the cycle done_o rises:
  // the bit stays set
  sys.normal(1, 2, 0, 0);
  program_pr(s, mask);
  expected_result = RES_PASSED;
  start_by_pin();
  wait_session_cycle(model.session_cycles() - 1);
  ends = mon_ends;
  host.write(reg_at(OBL_REG_IRQ_STATUS), 32'h1);
  wait_done(1000, ends);
  checks++;
  if (mon_done != mon_c0 + model.session_cycles() + 1)
    error($sformatf("done_o rose in session cycle %0d, %0d expected", mon_done - mon_c0,
                    model.session_cycles() + 1));
  check_end(outcome_pass(), "W1C meeting the set of its bit");
  sys.normal();
  host.write(reg_at(OBL_REG_IRQ_STATUS), 32'h7F);
  irq_status_shadow = '0;
  irq_known = 1'b0;
  expected_result = -1;
endtask

// Counters: clear on a strobed write, a clear meeting an increment
task automatic test_counters();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  int unsigned ends;
  power_up();
  setup_core(core_of(201));
  no_mask(mask);
  s = base_session(4, 2);
  run_pr("first session", s, mask);
  irq_session(s, mask, RES_FAILED, "failing session");
  irq_session(s, mask, RES_ABORTED, "aborted session");
  host.check(reg_at(OBL_REG_SESSIONS), 32'd3, '1, "SESSIONS");

  // Writes without strobes leave them, any strobed byte clears the whole counter
  host.write_strb(reg_at(OBL_REG_SESSIONS), 32'h0, 4'b0000, 3'b001);
  host.check(reg_at(OBL_REG_SESSIONS), 32'd3, '1, "SESSIONS after a write without strobes");
  host.write_strb(reg_at(OBL_REG_SESSIONS), 32'h0, 4'b0100, 3'b001);
  host.check(reg_at(OBL_REG_SESSIONS), 32'd0, '1, "SESSIONS after a write with one strobe");
  host.write_strb(reg_at(OBL_REG_FAILS), 32'h0, 4'hF, 3'b000, 1'b1);
  host.check(reg_at(OBL_REG_FAILS), 32'd1, '1, "FAILS after an unprivileged write");
  host.write(reg_at(OBL_REG_FAILS), 32'hFFFF_FFFF);
  host.write(reg_at(OBL_REG_ABORTS), 32'h1);
  host.check(reg_at(OBL_REG_FAILS), 32'd0, '1, "FAILS after a clear");
  host.check(reg_at(OBL_REG_ABORTS), 32'd0, '1, "ABORTS after a clear");
  sessions_expected = 0;
  fails_expected = 0;
  aborts_expected = 0;

  // Clear at the edge SESSIONS counts, the one ending the cycle done_o rises: it reads 1
  sys.normal(1, 2, 0, 0);
  program_pr(s, mask);
  start_by_pin();
  wait_session_cycle(model.session_cycles() - 1);
  ends = mon_ends;
  host.write(reg_at(OBL_REG_SESSIONS), 32'h0);
  wait_done(1000, ends);
  check_end(outcome_pass(), "SESSIONS cleared in the cycle it counts");
  sys.normal();
endtask

// Power-on self test: start_i tied high from reset with the build's defaults
task automatic test_post();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  if (!POST_BUILD) begin
    error("the power-on self test needs the build with the model's default signatures");
    return;
  end
  setup_core(post_core());
  post_model(mask);
  foreach (model.sig[j])
    if ((model.sig[j] & width_mask(MISR_W)) != (BUILD_SIGS[j] & width_mask(MISR_W)))
      error($sformatf("DEFAULT_SIGS %0d of the build is not the model's signature, regenerate it", j));
  for (int unsigned c = 0; c < NUM_CHAINS; c++)
    if (mask[c] != BUILD_MASK[c]) error("DEFAULT_MASK of the build is not the model's mask");

  start = 1'b1;
  power_up();
  note_start();
  start_cycle = cycle;
  wait_done();
  check_end(outcome_pass(), "power-on self test");
  check_loads("power-on self test", model.cfg.patterns);
  check_wave("power-on self test");
  check_request("power-on self test");
  wait_cycles(50);
  if (mon_requests != 1) error("start_i held high started another session");
  start = 1'b0;
endtask

// Default core of the power-on test: two unknown sources masked by the default mask
function automatic obl_core_cfg_t post_core();
  return core_of(1, 2);
endfunction

function automatic void post_model(ref bit mask[]);
  netlist.rule_chains(OBL_DEFAULT_CFG.capture, mask);
  model_session(default_session(), mask);
  model.run(netlist);
endfunction

// Power-on signatures of the default session, written as a build include
task automatic test_post_sigs();
  /* verilator no_inline_task */
  bit mask[];
  string path;
  int fd;
  logic [OBL_MAX_CHAINS-1:0] packed_mask = '0;
  if (!$value$plusargs("post_file=%s", path)) begin
    error("no +post_file given");
    return;
  end
  setup_core(post_core());
  post_model(mask);
  foreach (model.sig_unknown[j]) if (model.sig_unknown[j]) error("an unknown bit reaches a default signature");
  fd = $fopen(path, "w");
  if (fd == 0) begin
    error($sformatf("cannot write %0s", path));
    return;
  end
  $fdisplay(fd, "// Power-on defaults of the model's core, generated by the testbench");
  $fwrite(fd, "localparam obl_sig_table_t POST_SIGS = {");
  for (int j = OBL_MAX_SIGS - 1; j >= 0; j--)
    $fwrite(fd, "128'h%032h%0s", j < int'(model.sig.size()) ? model.sig[j] : obl_vec_t'(0),
            j == 0 ? "};\n" : ", ");
  foreach (mask[c]) packed_mask[c] = mask[c];
  $fdisplay(fd, "localparam logic [OBL_MAX_CHAINS-1:0] POST_MASK = 512'h%0h;", packed_mask);
  $fclose(fd);
  checks++;
  progress($sformatf("%0d signatures and the mask written to %0s", model.sig.size(), path));
endtask

// DET_EN 0: deterministic mode is a configuration error, the stream stays closed
task automatic test_nodet();
  /* verilator no_inline_task */
  bit mask[];
  obl_session_t s;
  power_up();
  setup_core(core_of(211));
  no_mask(mask);
  host.check(reg_at(OBL_REG_CAPS0), 32'(DET_EN) << 15, 32'h0000_8000, "CAPS0.DET_EN");
  s = base_session(4, 2);
  src.clear();
  src.junk = 1'b1;
  s.mode = 1'b1;
  write_session(s);
  start_by_pin();
  wait_done();
  check_end(outcome_none(RES_CONFIG_ERROR), "MODE 1 at DET_EN 0");
  s.mode = 1'b0;
  run_pr("pseudo-random session at DET_EN 0", s, mask);
  checks++;
  if (src.words_taken() != 0) error($sformatf("%0d stream words taken at DET_EN 0", src.words_taken()));
  src.clear();
endtask

// Pulses of one session against the dead cycles of the latest scan enable edge. Returns the
// pulses with scan_en_o low that still lie within DEAD_POST cycles of the rise before the fall.
function automatic int unsigned dead_cycle_pulses(string what);
  obl_session_t s = model.cfg;
  longint rise = -1000;
  longint fall = -1000;
  bit scan_prev = 1'b0;
  int unsigned in_window = 0;
  checks++;
  foreach (wave[t]) begin
    if (wave[t].scan_en && !scan_prev) rise = t;
    if (!wave[t].scan_en && scan_prev) fall = t;
    scan_prev = wave[t].scan_en;
    if (!wave[t].clk_en) continue;

    // Latest edge decides
    if (rise > fall && t - rise < longint'(s.dead_post)) begin
      error($sformatf("%0s: pulse in session cycle %0d, %0d cycles after scan_en_o rose, DEAD_POST %0d",
                      what, t, t - rise, s.dead_post));
      break;
    end
    if (fall > rise && t - fall < longint'(s.dead_pre)) begin
      error($sformatf("%0s: pulse in session cycle %0d, %0d cycles after scan_en_o fell, DEAD_PRE %0d",
                      what, t, t - fall, s.dead_pre));
      break;
    end

    // Count the ones the rise before would have kept clear
    if (!wave[t].scan_en && rise >= 0 && t - rise < longint'(s.dead_post)) in_window++;
  end
  return in_window;
endfunction

// Abort sampled in session cycle at, a few cycles after scan_en_o rose in cycle rise. A CTRL.ABORT
// strobe before session cycle 3 needs its setup in REQUEST, so it is timed from the start: cycle 0
// comes 3 + ack_latency cycles after it.
task automatic dead_abort_case(string what, obl_session_t s, bit mask[], longint rise, longint at,
                               bit by_ctrl, int unsigned ack_latency);
  /* verilator no_inline_task */
  longint reset_start = at + 1 + s.dead_pre;
  longint reset_end = reset_start + s.reset_cycles + s.settle;
  longint window_end = rise + s.dead_post;
  longint expected;
  int unsigned in_window;
  program_pr(s, mask);

  // Abort by pin or by CTRL.ABORT
  if (!by_ctrl) begin
    abort_session = at;
    start_by_pin();
  end else if (at >= 3) begin
    start_by_pin();
    abort_ctrl_at(at);
  end else begin
    start_by_pin();
    wait_cycle(start_cycle + ack_latency + at);
    abort_by_ctrl();
    if (session_cycle != at)
      error($sformatf("%0s: CTRL.ABORT strobe in session cycle %0d, %0d wanted", what, session_cycle,
                      at));
  end
  wait_done();
  abort_session = -1;

  // Registers, loads, request and every core-side cycle
  check_end(outcome_stopped(RES_ABORTED, at), what);
  check_loads(what, loads_by(at));
  check_request(what);
  check_wave(what, at + 1);
  if (mon_c0 != start_cycle + 3 + ack_latency)
    error($sformatf("%0s: session cycle 0 came %0d cycles after the start, %0d expected", what,
                    mon_c0 - start_cycle, 3 + ack_latency));

  // Reset pulses inside the rise's DEAD_POST window, as the latest-edge rule allows
  in_window = dead_cycle_pulses(what);
  expected = (window_end < reset_end ? window_end : reset_end) - reset_start;
  if (expected < 0) expected = 0;
  if (longint'(in_window) != expected)
    error($sformatf("%0s: %0d reset pulses within DEAD_POST cycles of the rise, %0d expected", what,
                    in_window, expected));
  if (in_window != 0)
    progress($sformatf("%0s: %0d reset pulses from session cycle %0d, %0d cycles after the rise, DEAD_POST %0d",
                       what, in_window, reset_start, reset_start - rise, s.dead_post));
endtask

// Aborts in each of the first cycles after scan_en_o rises, in SETTLE and in the gap after a
// capture, by pin and by CTRL.ABORT, with DEAD_POST above DEAD_PRE + 1 and at DEAD_PRE + 1
task automatic test_dead_abort();
  /* verilator no_inline_task */
  int unsigned ack_latency = 3;
  int unsigned pre[] = '{1, 2, 3};
  int unsigned post[] = '{15, 4, 4};
  int unsigned capture[] = '{2, 1, 3};
  int unsigned sessions = 0;
  bit mask[];
  power_up();
  no_mask(mask);
  sys.normal(ack_latency, ack_latency);

  foreach (pre[i]) begin
    obl_session_t s;
    longint rises[2];
    string places[2];

    // Scan enable as late in the core as DEAD_PRE allows
    setup_core(core_of(161 + i, 0, pre[i]));
    s = base_session(4, 2);
    s.dead_pre = pre[i];
    s.dead_post = post[i];
    s.capture = capture[i];
    s.settle = post[i];
    model_session(s, mask);
    rises = '{0, model.last_capture(2) + 1};
    places = '{"SETTLE", "the gap of pattern 2"};
    progress($sformatf("DEAD_PRE %0d, DEAD_POST %0d, CAPTURE %0d, SETTLE %0d, scan enable delay %0d",
                       pre[i], post[i], capture[i], s.settle, pre[i]));

    // Every cycle from the rise to the first one after its window
    foreach (rises[p]) begin
      for (int unsigned offset = 0; offset <= post[i]; offset++) begin
        for (int unsigned by_ctrl = 0; by_ctrl < 2; by_ctrl++) begin
          dead_abort_case($sformatf("DEAD_PRE %0d DEAD_POST %0d, %0s in %0s, %0d cycles after the rise",
                                    pre[i], post[i], by_ctrl ? "CTRL.ABORT" : "abort_i", places[p], offset),
                          s, mask, rises[p], rises[p] + offset, by_ctrl[0], ack_latency);
          sessions++;
        end
      end
    end
  end
  sys.normal();
  progress($sformatf("%0d aborted sessions", sessions));
endtask

task automatic run_test(string name);
  /* verilator no_inline_task */
  if (name.substr(0, 1) == "t_") begin
    power_up();
    obl_run_target(name);
    checks++;
    return;
  end
  if (name.substr(0, 1) == "p_") begin
    obl_run_probe(name);
    return;
  end
  case (name)
    "pr_pass": test_pr_pass();
    "det_pass": test_det_pass();
    "fault": test_fault();
    "interval": test_interval();
    "ldr1": test_ldr1();
    "ldr2": test_ldr2();
    "ldr3": test_ldr3();
    "ldr4": test_ldr4();
    "ldr5": test_ldr5();
    "resets": test_resets();
    "drops": test_drops();
    "meets": test_meets();
    "starts": test_starts();
    "cfg_mid": test_cfg_mid();
    "stream_early": test_stream_early();
    "starve": test_starve();
    "header": test_header();
    "apb_first": test_apb_first();
    "cfg_check": test_cfg_check();
    "regs": test_regs();
    "irq": test_irq();
    "counters": test_counters();
    "post": test_post();
    "post_sigs": test_post_sigs();
    "nodet": test_nodet();
    "dead_abort": test_dead_abort();
    default: error($sformatf("unknown test %s", name));
  endcase
endtask
