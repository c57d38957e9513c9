// Logic BIST target runs

// The testbench top provides host, sys, src, u_core, cfg_now, clk, error(), progress() and the
// build parameters. obl_run_target() runs one target whose name starts with t_.

obl_ref_model    tgt_model;
obl_core_netlist tgt_net;
int unsigned     tgt_sessions;
int unsigned     tgt_mismatches;

// Register programming
task automatic tgt_program(obl_session_t s);
  /* verilator no_inline_task */
  host.write(16'(REG_CFG), cfg_word(s));
  host.write(16'(REG_SHIFT_LEN), s.shift_len);
  host.write(16'(REG_PATTERNS), s.patterns);
  host.write(16'(REG_INTERVAL), s.interval);
  host.write(16'(REG_TIMING), timing_word(s));
  host.write(16'(REG_STREAM_TIMEOUT), s.stream_timeout);
  for (int unsigned w = 0; w < RING_W / 32; w++) host.write(16'(REG_SEED + 4 * w), s.seed[32*w+:32]);
  cfg_now = s;
endtask

task automatic tgt_program_mask(bit mask[]);
  /* verilator no_inline_task */
  for (int unsigned w = 0; w < (NUM_CHAINS + 31) / 32; w++) begin
    logic [31:0] word = '0;
    for (int unsigned b = 0; b < 32; b++)
      if (32 * w + b < NUM_CHAINS && 32 * w + b < mask.size()) word[b] = mask[32*w+b];
    host.write(16'(REG_MASK + 4 * w), word);
  end
endtask

task automatic tgt_program_sigs(obl_vec_t sigs[]);
  /* verilator no_inline_task */
  foreach (sigs[j])
    for (int unsigned w = 0; w < MISR_W / 32; w++)
      host.write(16'(REG_EXP_SIG + 16 * j + 4 * w), sigs[j][32*w+:32]);
endtask

// Queue the records of a deterministic session, paced ones by the stream rate rule
task automatic tgt_queue_records(bit paced, int unsigned stall_pm);
  /* verilator no_inline_task */
  src.clear();
  for (int unsigned k = 0; k < tgt_model.cfg.patterns; k++) begin
    logic [31:0] words[$];
    tgt_model.record(k, words);
    if (!paced) src.push_record(int'(k), words);
    else if (k == 0) src.push_record(0, words, obm_lbist_stream_src::REL_REQUEST);
    else src.push_record(int'(k), words, obm_lbist_stream_src::REL_SESSION, tgt_model.load_start(k - 1));
  end
  src.stall_pm = stall_pm;
endtask

// Start a session, wait for its end and read the result registers
task automatic tgt_start_wait(longint budget, output obl_outcome_t seen);
  /* verilator no_inline_task */
  logic [31:0] data;
  longint waited = 0;
  host.write(16'(REG_CTRL), 32'h1);
  repeat (4) @(posedge clk);
  if (budget > 40) repeat (budget - 40) @(posedge clk);
  do begin
    host.read(16'(REG_STATUS), data);
    waited++;
  end while (!(data[1] && !data[0]) && waited < budget + 1000);
  if (!data[1]) error($sformatf("session did not end within %0d status reads", waited));
  seen.result = data[10:8];
  host.read(16'(REG_APPLIED), data);
  seen.applied = data[24:0];
  host.read(16'(REG_CYCLES), data);
  seen.cycles = longint'(data);
  host.read(16'(REG_CHECKPOINTS), data);
  seen.compared = data[4:0];
  seen.failed = data[12:8];
  seen.first = data[20:16];
  seen.fail_sig = '0;
  if (seen.failed != 0)
    for (int unsigned w = 0; w < MISR_W / 32; w++) begin
      host.read(16'(REG_FAIL_SIG + 4 * w), data);
      seen.fail_sig[32*w+:32] = data;
    end
endtask

function automatic string tgt_outcome_text(obl_outcome_t o);
  return $sformatf("result %0d CYCLES %0d APPLIED %0d COMPARED %0d FAILED %0d FIRST %0d FAIL_SIG %0h",
                   o.result, o.cycles, o.applied, o.compared, o.failed, o.first, o.fail_sig);
endfunction

// Compare the registers and the port-observed cycles with the model
function automatic bit tgt_check(string what, obl_outcome_t expected, obl_outcome_t seen,
                                 bit port_cycles = 1'b1);
  bit same;
  checks++;
  same = expected.result == seen.result && expected.cycles == seen.cycles &&
      expected.applied == seen.applied && expected.compared == seen.compared &&
      expected.failed == seen.failed;
  if (expected.failed != 0)
    same &= expected.first == seen.first && expected.fail_sig == seen.fail_sig;
  if (port_cycles && u_core.session_cycles != expected.cycles) begin
    error($sformatf("%s: port cycles from test_mode_o rising to RELEASE %0d, expected %0d", what,
                    u_core.session_cycles, expected.cycles));
    same = 1'b0;
  end
  if (!same) begin
    tgt_mismatches++;
    error($sformatf("%s: expected %s", what, tgt_outcome_text(expected)));
    error($sformatf("%s: seen     %s", what, tgt_outcome_text(seen)));
  end
  return same;
endfunction

// Every load bit for bit, and the shifts in front of each capture
function automatic bit tgt_check_loads(string what, int unsigned count);
  string diff;
  int unsigned bad = u_core.compare_loads(tgt_model, 0, count, diff);
  checks++;
  if (u_core.num_loads() != count) begin
    error($sformatf("%s: %0d loads seen, %0d expected", what, u_core.num_loads(), count));
    return 1'b0;
  end
  if (bad != 0) begin
    error($sformatf("%s: %0d of %0d loads differ, first at %s", what, bad, count, diff));
    return 1'b0;
  end
  for (int unsigned k = 0; k < count; k++)
    if (u_core.load_shift_count(k) != tgt_model.cfg.shift_len) begin
      error($sformatf("%s: pattern %0d has %0d shift pulses, SHIFT_LEN %0d", what, k,
                      u_core.load_shift_count(k), tgt_model.cfg.shift_len));
      return 1'b0;
    end
  return 1'b1;
endfunction

// Random channel bits and masks for every record of the model's session
function automatic void tgt_random_records(obl_rng rng, int unsigned mask_every, int unsigned mask_pm);
  for (int unsigned k = 0; k < tgt_model.cfg.patterns; k++) begin
    obl_chan_t bits[];
    bit mask[];
    bit with_mask = mask_every != 0 && k % mask_every == 0;
    bits = new[tgt_model.steps()];
    foreach (bits[s]) bits[s] = obl_chan_t'(rng.next()) & ((obl_chan_t'(1) << NUM_INPUTS) - 1);
    mask = new[NUM_CHAINS];
    foreach (mask[c]) mask[c] = rng.below(1000) < mask_pm;
    tgt_model.set_record(k, bits, with_mask, mask);
  end
endfunction

function automatic void tgt_new_core(int unsigned seed, int unsigned min_len, int unsigned max_len,
                                     int unsigned unknowns);
  obl_core_cfg_t c = default_core(NUM_CHAINS, max_len);
  c.seed = seed;
  c.min_len = min_len;
  c.unknown_sources = unknowns;
  c.se_delay = SE_DELAY;
  tgt_net = new(c);
  u_core.set_netlist(tgt_net);
endfunction

function automatic obl_session_t tgt_base(int unsigned shift_len, int unsigned patterns,
                                          int unsigned interval);
  obl_session_t s = default_session();
  s.shift_len = shift_len;
  s.patterns = patterns;
  s.interval = interval;
  s.settle = (NUM_CHAINS + 31) / 32 + 6;
  s.reset_cycles = 4;
  s.dead_pre = SE_DELAY > 2 ? SE_DELAY : 2;
  s.dead_post = SE_DELAY > 2 ? SE_DELAY : 2;
  s.ack_timeout = 0;
  s.stream_timeout = 0;
  return s;
endfunction

// Pseudo-random session of the fault runs, short settle and reset to keep every run brief
function automatic obl_session_t tgt_short();
  obl_session_t s = tgt_base(6, 12, 3);
  s.settle = s.dead_post;
  s.reset_cycles = 1;
  return s;
endfunction

// One golden session on the DUT against the model, registers and loads
task automatic tgt_golden(string what, bit paced, int unsigned stall_pm, output obl_outcome_t seen,
                          output bit ok);
                            /* verilator no_inline_task */
  obl_outcome_t expected = tgt_model.outcome(tgt_model.sig, tgt_model.sig);
  int unsigned resets = u_core.releases_reset;
  tgt_program(tgt_model.cfg);
  tgt_program_mask(tgt_model.static_mask);
  tgt_program_sigs(tgt_model.sig);
  if (tgt_model.cfg.mode) tgt_queue_records(paced, stall_pm);
  u_core.clear_loads();
  u_core.clear_fault();
  tgt_start_wait(tgt_model.session_cycles(), seen);
  tgt_sessions++;
  ok = 1'b1;
  foreach (tgt_model.sig_unknown[j])
    if (tgt_model.sig_unknown[j]) begin
      error($sformatf("%s: the model sees an unknown bit in checkpoint %0d", what, j));
      ok = 1'b0;
    end
  if (stall_pm == 0) ok &= tgt_check(what, expected, seen);
  else begin
    obl_outcome_t stalled = expected;
    stalled.cycles = seen.cycles;
    ok &= tgt_check(what, stalled, seen, 1'b0);
    if (u_core.session_cycles != seen.cycles) begin
      error($sformatf("%s: CYCLES %0d, port cycles %0d", what, seen.cycles, u_core.session_cycles));
      ok = 1'b0;
    end
  end
  ok &= tgt_check_loads(what, tgt_model.cfg.patterns);
  if (u_core.releases_reset != resets + 1) begin
    error($sformatf("%s: the session did not end with the core's reset", what));
    ok = 1'b0;
  end
endtask

// Checkpoints compared before a cycle that stops the session, e + 2 before it
function automatic int unsigned tgt_compared_before(longint at);
  int unsigned count = 0;
  for (int unsigned j = 0; j < tgt_model.checkpoints(); j++) begin
    if (tgt_model.checkpoint_end(j) + 2 == at)
      error($sformatf("cycle %0d is the compare cycle of checkpoint %0d, choose another", at, j));
    if (tgt_model.checkpoint_end(j) + 2 < at) count++;
  end
  return count;
endfunction

// Cycle count of every session against the formula
task automatic tgt_period();
  /* verilator no_inline_task */
  obl_rng rng = new(11);
  int unsigned good = 0;
  int unsigned runs = 0;
  obl_outcome_t seen;
  bit ok;
  tgt_new_core(21, 4, 8, 0);
  for (int unsigned mode = 0; mode < (DET_EN ? 2 : 1); mode++)
    for (int unsigned d = 0; d < 3; d++)
      for (int unsigned capture = 1; capture <= 4; capture++)
        for (int unsigned i = 0; i < 2; i++) begin
          int unsigned divs[3] = '{1, 2, 16};
          int unsigned inits[2] = '{0, 15};
          obl_session_t s = tgt_base(8, 3, 2);
          string what;
          s.mode = mode[0];
          s.shift_div = divs[d];
          s.capture = capture;
          s.init_steps = inits[i];
          s.seed = {rng.next(), rng.next(), rng.next(), rng.next()} | 1;
          what = $sformatf("mode %0d SHIFT_DIV %0d CAPTURE %0d INIT_STEPS %0d", mode, divs[d],
                           capture, inits[i]);
          tgt_model.set_session(s);
          if (s.mode) tgt_random_records(rng, 2, 100);
          tgt_model.run(tgt_net);
          tgt_golden(what, 1'b0, 0, seen, ok);
          runs++;
          if (ok) good++;
          progress($sformatf("%s: T %0d, CYCLES %0d, formula %0d, port %0d", what, tgt_model.period(),
                             seen.cycles, tgt_model.session_cycles(), u_core.session_cycles));
        end

  // Acknowledge lost in SETTLE, LOOP, STOP and RESET
  begin
    obl_session_t s = tgt_base(8, 3, 2);
    longint stop_start;
    s.seed = 128'h5;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    stop_start = tgt_model.loop_end();
    for (int unsigned n = 0; n < 4; n++) begin
      longint at_cycles[4];
      longint at;
      obl_outcome_t expected;
      at_cycles = '{3, 20, stop_start, stop_start + s.dead_pre + 2};
      at = at_cycles[n];
      tgt_program(s);
      tgt_program_mask(tgt_model.static_mask);
      tgt_program_sigs(tgt_model.sig);
      sys.drop(at);
      tgt_start_wait(tgt_model.lost_cycles(at), seen);
      sys.normal();
      expected.result = RES_ACK_LOST;
      expected.cycles = tgt_model.lost_cycles(at);
      expected.applied = tgt_model.applied_by(at);
      expected.compared = tgt_compared_before(at);
      expected.failed = 0;
      expected.first = 0;
      expected.fail_sig = '0;
      runs++;
      if (u_core.ack_lost_at != at)
        error($sformatf("acknowledge lost: dropped in session cycle %0d, asked for %0d",
                        u_core.ack_lost_at, at));
      else if (tgt_check($sformatf("acknowledge lost in cycle %0d", at), expected, seen)) good++;
      progress($sformatf("acknowledge lost in cycle %0d: CYCLES %0d, formula %0d", at, seen.cycles,
                         tgt_model.lost_cycles(at)));
    end
  end

  // Abort pin in a LOOP cycle
  begin
    obl_session_t s = tgt_base(8, 3, 2);
    obl_outcome_t expected;
    longint at = 17;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    tgt_program(s);
    tgt_program_sigs(tgt_model.sig);
    abort_session = at;
    tgt_start_wait(tgt_model.abort_cycles(at), seen);
    abort_session = -1;
    expected.result = RES_ABORTED;
    expected.cycles = tgt_model.abort_cycles(at);
    expected.applied = tgt_model.applied_by(at);
    expected.compared = tgt_compared_before(at);
    expected.failed = 0;
    expected.first = 0;
    expected.fail_sig = '0;
    runs++;
    if (tgt_check($sformatf("abort in cycle %0d", at), expected, seen)) good++;
    progress($sformatf("abort in cycle %0d: CYCLES %0d, formula %0d", at, seen.cycles,
                       tgt_model.abort_cycles(at)));
  end

  // STOP_ON_FAIL on a fault that fails the first checkpoint
  begin
    obl_session_t s = tgt_base(8, 6, 2);
    int stopped = 0;
    s.stop_on_fail = 1'b1;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    for (int unsigned i = 0; i < tgt_net.num_faults() && stopped < 2; i += 7) begin
      obl_fault_t f = tgt_net.fault_at(i);
      obl_outcome_t expected = tgt_model.fault_outcome(f);
      if (expected.failed == 0) continue;
      tgt_program(s);
      tgt_program_sigs(tgt_model.sig);
      u_core.set_fault(f);
      tgt_start_wait(expected.cycles, seen);
      u_core.clear_fault();
      runs++;
      if (tgt_check($sformatf("STOP_ON_FAIL, fault %s", tgt_net.fault_name(f)), expected, seen)) good++;
      progress($sformatf("STOP_ON_FAIL at checkpoint %0d: CYCLES %0d, formula %0d", expected.first,
                         seen.cycles, expected.cycles));
      stopped++;
    end
  end
  $display("period: %0d of %0d sessions match the cycle formula", good, runs);
endtask

// Stream rate with a paced source, then loads and signatures under stalls
task automatic tgt_rate(int unsigned shift_len, int unsigned patterns);
  /* verilator no_inline_task */
  obl_rng rng = new(5);
  obl_session_t s = tgt_base(shift_len, patterns, (patterns + NUM_SIGS - 1) / NUM_SIGS);
  obl_outcome_t seen;
  bit ok;
  longint waits;
  longint worst_period = 0;
  int unsigned late = 0;
  if (!DET_EN) begin
    error("the stream rate needs a build with DET_EN 1");
    return;
  end
  tgt_new_core(33, shift_len / 2, shift_len, 0);
  s.mode = 1'b1;
  s.init_steps = RING_W / NUM_INPUTS;
  s.capture = 2;
  tgt_model.set_session(s);
  tgt_random_records(rng, 1, 150);
  tgt_model.run(tgt_net);

  // Paced source, no stall
  tgt_golden("paced source", 1'b1, 0, seen, ok);
  waits = seen.cycles - tgt_model.session_cycles();
  for (int unsigned k = 0; k < u_core.num_loads(); k++) begin
    longint at = u_core.load_cycle(k) - u_core.test_start;
    if (at != tgt_model.first_capture(k)) begin
      if (late == 0)
        error($sformatf("pattern %0d captures in session cycle %0d, %0d without waits", k, at,
                        tgt_model.first_capture(k)));
      late++;
    end
    if (k > 0 && u_core.load_cycle(k) - u_core.load_cycle(k - 1) > worst_period)
      worst_period = u_core.load_cycle(k) - u_core.load_cycle(k - 1);
  end
  $display("rate: %0d chains, waits %0d cycles, %0d of %0d patterns late, period %0d measured, %0d formula",
           NUM_CHAINS, waits, late, u_core.num_loads(), worst_period, tgt_model.period());
  if (waits != 0) error($sformatf("paced source: steps waited %0d cycles", waits));

  // Random stalls
  for (int unsigned n = 0; n < 3; n++) begin
    int unsigned rates[3] = '{300, 600, 900};
    tgt_golden($sformatf("stalls %0d per mille", rates[n]), 1'b1, rates[n], seen, ok);
    $display("rate: stalls %0d per mille, waits %0d cycles, signature %0s", rates[n],
             seen.cycles - tgt_model.session_cycles(), seen.result == RES_PASSED ? "as the model" : "differs");
  end
  src.clear();
endtask

// Test cubes encoded into channel bits and seen in the core
task automatic tgt_encode();
  /* verilator no_inline_task */
  obl_encoder enc;
  obl_rng rng = new(17);
  int unsigned pcts[3] = '{1, 2, 5};
  int unsigned cubes[3] = '{20, 40, 20};
  int unsigned encoded[3];
  obl_chan_t bits[$][];
  int unsigned cube_chain[$][$];
  int unsigned cube_pos[$][$];
  bit cube_value[$][$];
  obl_session_t s = tgt_base(256, 8, 1);
  obl_outcome_t seen;
  bit ok;
  int unsigned wrong = 0;
  if (!DET_EN || NUM_CHAINS != 64 || RING_W != 64 || NUM_INPUTS != 8) begin
    error("the encoding target needs the default build: 64 chains, ring 64, 8 inputs");
    return;
  end
  tgt_new_core(41, 256, 256, 0);
  enc = new(RING_W, NUM_INPUTS, RING_W / NUM_INPUTS, 256);
  foreach (pcts[p]) begin
    encoded[p] = 0;
    for (int unsigned n = 0; n < cubes[p]; n++) begin
      bit used[int unsigned];
      int unsigned chains[$];
      int unsigned positions[$];
      bit values[$];
      obl_chan_t result[];
      int unsigned care = NUM_CHAINS * 256 * pcts[p] / 100;
      enc.clear();
      while (chains.size() < care) begin
        int unsigned c = rng.below(NUM_CHAINS);
        int unsigned q = rng.below(256);
        if (used.exists(c * 256 + q)) continue;
        used[c*256+q] = 1'b1;
        chains.push_back(c);
        positions.push_back(q);
        values.push_back(rng.coin());
        enc.add_care(c, q, values[$]);
      end
      if (enc.encode(result, rng.next() | 1)) begin
        encoded[p]++;
        bits.push_back(result);
        cube_chain.push_back(chains);
        cube_pos.push_back(positions);
        cube_value.push_back(values);
      end
    end
    $display("encoded %0d%% care: %0d of %0d", pcts[p], encoded[p], cubes[p]);
  end

  // Every encoded cube in one deterministic session
  s.mode = 1'b1;
  s.init_steps = RING_W / NUM_INPUTS;
  s.patterns = bits.size();
  s.interval = (bits.size() + NUM_SIGS - 1) / NUM_SIGS;
  tgt_model.set_session(s);
  foreach (bits[k]) begin
    bit none[];
    tgt_model.set_record(k, bits[k], 1'b0, none);
  end
  tgt_model.run(tgt_net);
  tgt_golden("encoded cubes", 1'b0, 0, seen, ok);
  foreach (cube_chain[k])
    foreach (cube_chain[k][i])
      if (k < u_core.num_loads() &&
          u_core.load_bit(k, cube_chain[k][i], cube_pos[k][i]) != cube_value[k][i]) begin
        if (wrong == 0)
          error($sformatf("cube %0d: chain %0d position %0d loads %0d, cube %0d", k, cube_chain[k][i],
                          cube_pos[k][i], !cube_value[k][i], cube_value[k][i]));
        wrong++;
      end
  $display("encode: %0d of %0d cubes at 2%% care encoded (%0d%%), %0d care bits wrong in the core",
           encoded[1], cubes[1], 100 * encoded[1] / cubes[1], wrong);
  if (100 * encoded[1] < 95 * cubes[1]) error("fewer than 95% of the 2% cubes encoded");
endtask

// Every fault fails at the checkpoint the model predicts, and no other fails
task automatic tgt_detect();
  /* verilator no_inline_task */
  obl_session_t s = tgt_short();
  int unsigned total;
  int unsigned predicted = 0;
  int unsigned good = 0;
  obl_outcome_t seen;
  bit ok;
  tgt_new_core(51, 2, 6, 0);
  total = tgt_net.num_faults();
  progress($sformatf("%0d flops, %0d gates, %0d faults", tgt_net.num_flops, tgt_net.num_gates, total));
  if (total < 2000) error($sformatf("only %0d faults in the core model", total));
  for (int unsigned capture = 1; capture <= 2; capture++) begin
    int unsigned first = capture == 1 ? 0 : total / 2;
    int unsigned last = capture == 1 ? total / 2 : total;
    s.capture = capture;
    s.stop_on_fail = 1'b0;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    tgt_golden($sformatf("fault-free, CAPTURE %0d", capture), 1'b0, 0, seen, ok);
    for (int unsigned i = first; i < last; i++) begin
      obl_fault_t f = tgt_net.fault_at(i);
      obl_outcome_t expected;
      s.stop_on_fail = i[0];
      tgt_model.cfg.stop_on_fail = s.stop_on_fail;
      expected = tgt_model.fault_outcome(f);
      if (expected.failed != 0) predicted++;
      host.write(16'(REG_CFG), cfg_word(s));
      cfg_now = s;
      u_core.set_fault(f);
      tgt_start_wait(expected.cycles, seen);
      tgt_sessions++;
      if (tgt_check($sformatf("fault %0d %s, CAPTURE %0d, STOP_ON_FAIL %0d", i, tgt_net.fault_name(f),
                              capture, s.stop_on_fail), expected, seen)) good++;
      if ((i + 1) % 500 == 0) progress($sformatf("%0d faults run, %0d as predicted", i + 1, good));
    end
    u_core.clear_fault();
  end
  $display("detect: %0d faults, %0d predicted to fail, %0d as predicted, %0d differ", total, predicted,
           good, total - good);
endtask

// Fault-free sessions with every unknown source masked by the rule
task automatic tgt_clean(int unsigned capture);
  /* verilator no_inline_task */
  obl_rng rng = new(60 + capture);
  obl_session_t s = tgt_short();
  bit mask[];
  int unsigned masked = 0;
  int unsigned fails = 0;
  obl_outcome_t seen;
  bit ok;
  tgt_new_core(61, 2, 6, 4);
  tgt_net.rule_chains(capture, mask);
  foreach (mask[c]) masked += mask[c];
  s.capture = capture;
  tgt_model.set_session(s);
  tgt_model.set_static_mask(mask);
  tgt_program_mask(mask);
  for (int unsigned n = 0; n < 100; n++) begin
    s.seed = {rng.next(), rng.next(), rng.next(), rng.next()} | 1;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    tgt_golden($sformatf("clean session %0d", n), 1'b0, 0, seen, ok);
    if (seen.result != RES_PASSED || seen.failed != 0) fails++;
  end
  $display("clean: CAPTURE %0d, %0d unknown sources, %0d chains masked, %0d fails over 100 sessions",
           capture, 4, masked, fails);
endtask

// One unknown source left unmasked must fail
task automatic tgt_unmasked();
  /* verilator no_inline_task */
  obl_rng rng = new(70);
  obl_session_t s = tgt_short();
  bit mask[];
  int unsigned source_chain = 0;
  int unsigned failed_sessions = 0;
  obl_outcome_t seen;
  tgt_new_core(61, 2, 6, 4);
  tgt_net.rule_chains(1, mask);
  foreach (tgt_net.unknown[f]) if (tgt_net.unknown[f]) source_chain = tgt_net.flop_chain[f];
  mask[source_chain] = 1'b0;
  tgt_model.set_static_mask(mask);
  for (int unsigned n = 0; n < 3; n++) begin
    bit flagged = 1'b0;
    s.seed = {rng.next(), rng.next(), rng.next(), rng.next()} | 1;
    tgt_model.set_session(s);
    tgt_model.run(tgt_net);
    foreach (tgt_model.sig_unknown[j]) flagged |= tgt_model.sig_unknown[j];
    if (!flagged) error("the model sees no unknown bit with the source unmasked");
    tgt_program(s);
    tgt_program_mask(mask);
    tgt_program_sigs(tgt_model.sig);
    u_core.clear_fault();
    tgt_start_wait(tgt_model.session_cycles(), seen);
    tgt_sessions++;
    checks++;
    if (seen.result == RES_FAILED) begin
      failed_sessions++;
      if (!tgt_model.sig_unknown[seen.first])
        error($sformatf("checkpoint %0d failed, which the model sees without unknown bits", seen.first));
    end
    progress($sformatf("source on chain %0d unmasked: %s", source_chain, tgt_outcome_text(seen)));
  end
  $display("unmasked: %0d of 3 sessions failed with one unknown source unmasked", failed_sessions);
  if (failed_sessions != 3) error("a session with an unmasked unknown source passed");
endtask

// Find a cube that detects a fault at the first capture from weighted random flop values. The
// cube keeps the flops that feed the observer which saw the fault.
function automatic bit tgt_find_cube(obl_fault_t f, obl_rng rng, ref int unsigned flops[$],
                                     ref bit values[$]);
  int unsigned observers[$];
  tgt_net.observers(f.gate, observers);
  if (observers.size() == 0) return 1'b0;
  for (int unsigned round = 0; round < 32; round++) begin
    obl_lanes_t good_v[$];
    obl_lanes_t good_x[$];
    good_v.delete();
    good_x.delete();
    for (int unsigned n = 0; n < tgt_net.num_flops; n++) begin
      int unsigned bias = rng.below(4) == 0 ? rng.below(4) : round % 4;
      obl_lanes_t v = rng.lanes();
      case (bias)
        1: v |= rng.lanes() | rng.lanes() | rng.lanes();
        2: v &= rng.lanes() & rng.lanes() & rng.lanes();
        3: v |= rng.lanes() | rng.lanes() | rng.lanes() | rng.lanes() | rng.lanes();
        default: ;
      endcase
      tgt_net.cur_v[n] = v;
      tgt_net.cur_x[n] = '0;
    end
    tgt_net.capture(NO_FAULT);
    foreach (observers[o]) begin
      good_v.push_back(tgt_net.nxt_v[observers[o]]);
      good_x.push_back(tgt_net.nxt_x[observers[o]]);
    end
    tgt_net.capture(f);
    foreach (observers[o]) begin
      int unsigned n = observers[o];
      obl_lanes_t diff = (good_v[o] ^ tgt_net.nxt_v[n]) & ~good_x[o] & ~tgt_net.nxt_x[n];
      if (diff != 0) begin
        int unsigned lane = 0;
        int unsigned feed[$];
        while (!diff[lane]) lane++;
        tgt_net.support(n, feed);
        flops.delete();
        values.delete();
        foreach (feed[i]) begin
          flops.push_back(feed[i]);
          values.push_back(tgt_net.cur_v[feed[i]][lane]);
        end
        return 1'b1;
      end
    end
  end
  return 1'b0;
endfunction

// Stuck-at coverage of pseudo-random patterns, then with deterministic top-up patterns
task automatic tgt_coverage();
  /* verilator no_inline_task */
  obl_rng rng = new(81);
  obl_session_t s = tgt_base(6, 256, 32);
  obl_encoder enc;
  int unsigned total;
  int unsigned random_hits = 0;
  int unsigned topup_hits = 0;
  int unsigned missed[$];
  int unsigned still[$];
  int unsigned no_cube = 0;
  int unsigned pattern_cares[$][$];
  bit pattern_values[$][$];
  obl_chan_t pattern_bits[$][];
  obl_outcome_t seen;
  bit ok;
  int unsigned dut_checked = 0;
  if (!DET_EN) begin
    error("the top-up patterns need a build with DET_EN 1");
    return;
  end
  tgt_new_core(51, 2, 6, 0);
  total = tgt_net.num_faults();

  // Pseudo-random patterns alone
  tgt_model.set_session(s);
  tgt_model.run(tgt_net);
  tgt_golden("pseudo-random coverage session", 1'b0, 0, seen, ok);
  for (int unsigned i = 0; i < total; i++) begin
    if (tgt_model.fault_checkpoint(tgt_net.fault_at(i)) >= 0) random_hits++;
    else missed.push_back(i);
  end
  $display("coverage: pseudo-random %0d patterns detect %0d of %0d faults (%0d.%01d%%)", s.patterns,
           random_hits, total, 1000 * random_hits / total / 10, 1000 * random_hits / total % 10);

  // Cubes for the missed faults, merged into as few patterns as the encoder allows
  enc = new(RING_W, NUM_INPUTS, RING_W / NUM_INPUTS, s.shift_len);
  foreach (missed[m]) begin
    int unsigned flops[$];
    bit values[$];
    bit placed = 1'b0;
    if (!tgt_find_cube(tgt_net.fault_at(missed[m]), rng, flops, values)) begin
      no_cube++;
      continue;
    end
    foreach (pattern_cares[p]) begin
      bit clash = 1'b0;
      obl_chan_t result[];
      foreach (flops[i])
        foreach (pattern_cares[p][q])
          if (pattern_cares[p][q] == flops[i] && pattern_values[p][q] != values[i]) clash = 1'b1;
      if (clash) continue;
      enc.clear();
      foreach (pattern_cares[p][q])
        enc.add_care(tgt_net.flop_chain[pattern_cares[p][q]], tgt_net.flop_pos[pattern_cares[p][q]],
                     pattern_values[p][q]);
      foreach (flops[i]) enc.add_care(tgt_net.flop_chain[flops[i]], tgt_net.flop_pos[flops[i]], values[i]);
      if (!enc.encode(result)) continue;
      begin
        int unsigned cares[$] = pattern_cares[p];
        bit merged[$] = pattern_values[p];
        foreach (flops[i]) begin
          cares.push_back(flops[i]);
          merged.push_back(values[i]);
        end
        pattern_cares[p] = cares;
        pattern_values[p] = merged;
      end
      placed = 1'b1;
      break;
    end
    if (!placed) begin
      obl_chan_t result[];
      enc.clear();
      foreach (flops[i]) enc.add_care(tgt_net.flop_chain[flops[i]], tgt_net.flop_pos[flops[i]], values[i]);
      if (enc.encode(result)) begin
        pattern_cares.push_back(flops);
        pattern_values.push_back(values);
      end else no_cube++;
    end
  end
  foreach (pattern_cares[p]) begin
    obl_chan_t result[];
    enc.clear();
    foreach (pattern_cares[p][q])
      enc.add_care(tgt_net.flop_chain[pattern_cares[p][q]], tgt_net.flop_pos[pattern_cares[p][q]],
                   pattern_values[p][q]);
    void'(enc.encode(result, rng.next() | 1));
    pattern_bits.push_back(result);
  end
  progress($sformatf("%0d missed faults, %0d without a cube, %0d top-up patterns", missed.size(),
                     no_cube, pattern_bits.size()));

  // Top-up session on the DUT
  if (pattern_bits.size() == 0) begin
    error("no top-up pattern could be built");
    return;
  end
  s.mode = 1'b1;
  s.init_steps = RING_W / NUM_INPUTS;
  s.patterns = pattern_bits.size();
  s.interval = (pattern_bits.size() + NUM_SIGS - 1) / NUM_SIGS;
  tgt_model.set_session(s);
  foreach (pattern_bits[k]) begin
    bit none[];
    tgt_model.set_record(k, pattern_bits[k], 1'b0, none);
  end
  tgt_model.run(tgt_net);
  tgt_golden("top-up session", 1'b0, 0, seen, ok);
  foreach (missed[m]) begin
    obl_fault_t f = tgt_net.fault_at(missed[m]);
    obl_outcome_t expected = tgt_model.fault_outcome(f);
    if (expected.failed == 0) begin
      still.push_back(missed[m]);
      continue;
    end
    topup_hits++;

    // A few of them on the DUT as well
    if (dut_checked < 8) begin
      tgt_program_sigs(tgt_model.sig);
      tgt_queue_records(1'b0, 0);
      u_core.set_fault(f);
      tgt_start_wait(expected.cycles, seen);
      u_core.clear_fault();
      void'(tgt_check($sformatf("top-up fault %s", tgt_net.fault_name(f)), expected, seen));
      dut_checked++;
    end
  end
  $display("coverage: with %0d top-up patterns %0d of %0d faults (%0d.%01d%%), %0d missed",
           pattern_bits.size(), random_hits + topup_hits, total,
           1000 * (random_hits + topup_hits) / total / 10, 1000 * (random_hits + topup_hits) / total % 10,
           still.size());
  foreach (still[m]) $display("coverage: missed %s", tgt_net.fault_name(tgt_net.fault_at(still[m])));
  if (topup_hits == 0) error("the top-up patterns detect none of the missed faults");
endtask

// Entry from the testbench
task automatic obl_run_target(string name);
  /* verilator no_inline_task */
  tgt_model = new(NUM_CHAINS, RING_W, MISR_W, NUM_INPUTS, NUM_SIGS);
  tgt_sessions = 0;
  tgt_mismatches = 0;

  // Published taps of the first three chains at W = 64
  if (RING_W == 64) begin
    int unsigned published[9] = '{29, 50, 34, 60, 57, 51, 29, 38, 48};
    checks++;
    for (int unsigned i = 0; i < 9; i++)
      if (tgt_model.tap(i / 3, i % 3) != published[i])
        error($sformatf("chain %0d tap %0d drawn as %0d, published %0d", i / 3, i % 3,
                        tgt_model.tap(i / 3, i % 3), published[i]));
  end

  case (name)
    "t_period": tgt_period();
    "t_rate": tgt_rate(64, 12);
    "t_rate512": begin
      if (NUM_CHAINS != 512) error("t_rate512 needs the 512-chain build");
      else tgt_rate(32, 12);
    end
    "t_encode": tgt_encode();
    "t_detect": tgt_detect();
    "t_clean1": tgt_clean(1);
    "t_clean2": tgt_clean(2);
    "t_unmasked": tgt_unmasked();
    "t_coverage": tgt_coverage();
    default: error($sformatf("unknown target run %s", name));
  endcase
  if (u_core.errors != 0) error($sformatf("the core model saw %0d errors", u_core.errors));
  progress($sformatf("%0d sessions, %0d differ from the model", tgt_sessions, tgt_mismatches));
endtask
