// Full-size system tests

typedef logic [OBM_MAX_ARRAYS-1:0] big_vector_t;

// True contents of every array, from the RAM model after the start and from then on the accepted
// mission writes. With a clean map every raw word in the RAM model equals its true word.
obm_tb_pkg::word_t big_truth[NUM_ARRAYS][];
bit big_track = 1'b0;

always @(posedge clk) begin
  int unsigned address;
  if (big_track)
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      if (m_req[k] === 1'b1 && m_ready[k] === 1'b1 && m_we[k] === 1'b1) begin
        address = int'(m_addr[k*OBM_ADDR_W+:OBM_ADDR_W]);
        if (address < DEPTH[k])
          big_truth[k][address] = obm_tb_pkg::word_t'(m_wdata[k*MAX_W+:MAX_W]) &
              obm_tb_pkg::rams[k].mask;
      end
    end
end

// Vector helpers
function automatic big_vector_t big_all();
  big_vector_t bits = '0;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) bits[k] = 1'b1;
  return bits;
endfunction

function automatic big_vector_t big_domain(int unsigned d);
  big_vector_t bits = '0;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) if (DOMAIN[k] == d) bits[k] = 1'b1;
  return bits;
endfunction

function automatic int unsigned big_count(big_vector_t bits);
  int unsigned count = 0;
  for (int unsigned k = 0; k < OBM_MAX_ARRAYS; k++) count += bits[k];
  return count;
endfunction

function automatic big_vector_t big_set(int unsigned list[]);
  big_vector_t bits = '0;
  foreach (list[i]) bits[list[i]] = 1'b1;
  return bits;
endfunction

task automatic big_read_vector(logic [11:0] base, output big_vector_t bits);
  logic [31:0] word;
  for (int j = 0; j < 4; j++) begin
    rd(greg(base + 12'(4 * j)), word);
    bits[32*j+:32] = word;
  end
endtask

task automatic big_write_vector(logic [11:0] base, big_vector_t bits);
  for (int j = 0; j < 4; j++) wr(greg(base + 12'(4 * j)), bits[32*j+:32]);
endtask

task automatic big_check_vector(logic [11:0] base, big_vector_t expected, string what);
  big_vector_t bits;
  big_read_vector(base, bits);
  if (bits !== expected)
    fail($sformatf(
         "%s reads %032h, %032h expected (differ in %032h)", what, bits, expected, bits ^ expected
         ));
endtask

function automatic logic [31:0] big_status_word(int unsigned k, logic [1:0] state,
                                                logic [1:0] outcome, logic [2:0] cause,
                                                logic [7:0] mask, bit starved, int unsigned consec);
  return {
    1'b0,
    3'(DOMAIN[k]),
    8'(consec > 255 ? 255 : consec),
    starved,
    first_pair_of(mask),
    mask,
    1'b0,
    cause,
    outcome,
    state
  };
endfunction

function automatic logic [31:0] big_log_word(int unsigned k, logic [7:0] mask);
  return {1'b1, 7'h0, mask, 1'b0, first_pair_of(mask), 1'b0, 3'(DOMAIN[k]), 1'b0, 7'(k)};
endfunction

// Take the RAM model contents as the truth, every map being clean
task automatic big_snapshot();
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    big_truth[k] = new[DEPTH[k]];
    for (int a = 0; a < int'(DEPTH[k]); a++) big_truth[k][a] = obm_tb_pkg::rams[k].mem[a];
  end
  big_track = 1'b1;
endtask

// Words of array k whose raw value differs from the true one
function automatic int unsigned big_raw_mismatches(int unsigned k, bit report);
  int unsigned count = 0;
  for (int a = 0; a < int'(DEPTH[k]); a++) begin
    if (obm_tb_pkg::rams[k].mem[a] != big_truth[k][a]) begin
      count++;
      if (report && count <= 3)
        $display(
            "array %0d word %0d: raw %h, true %h", k, a, obm_tb_pkg::rams[k].mem[a], big_truth[k][a]
        );
    end
  end
  return count;
endfunction

// Stop the masters, then compare every raw word with its true word
task automatic big_check_memory(string when);
  obm_sys_traffic_t saved[NUM_ARRAYS];
  int unsigned bad_arrays = 0;
  int unsigned bad_words = 0;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    saved[k]   = traffic[k];
    traffic[k] = TRAFFIC_NONE;
  end
  cycles(8);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    int unsigned count = big_raw_mismatches(k, bad_arrays < 4);
    if (count != 0) begin
      bad_arrays++;
      bad_words += count;
    end
  end
  $display("[%0t] %s: %0d arrays with raw words differing from the true ones (%0d words)", $time,
           when, bad_arrays, bad_words);
  if (bad_arrays != 0)
    fail($sformatf(
         "%s: %0d arrays hold %0d words that are not their last written value",
         when,
         bad_arrays,
         bad_words
         ));
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = saved[k];
endtask

// Poll STATUS.IN_FLIGHT until it reaches a value
task automatic big_wait_in_flight(int unsigned count, int unsigned limit, string what);
  logic [31:0] status;
  longint unsigned start = cycle;
  do rd(greg(REG_STATUS), status); while (status[7:0] != count && cycle - start < limit);
  if (status[7:0] != count)
    fail($sformatf(
         "%s: %0d in flight after %0d cycles, %0d expected", what, status[7:0], limit, count));
endtask

// Sum of one counter over the domains
task automatic big_counter_sum(logic [11:0] offset, output longint unsigned sum);
  logic [31:0] data;
  sum = 0;
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    rd(dreg(d, offset), data);
    sum += data;
  end
endtask

// Check one terminal event per START, nothing in flight and the counters against the root
task automatic big_check_root(string when);
  logic [31:0] runs;
  logic [31:0] aborts;
  logic [31:0] fails;
  longint unsigned starts = 0;
  longint unsigned restores = 0;
  longint unsigned terminals = 0;
  int unsigned open = 0;
  int unsigned unmatched = 0;

  // Match the events of each array
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    starts += root_starts[k];
    restores += root_restoring[k];
    terminals += root_terminals[k];
    if (root_in_flight[k]) open++;
    if (root_starts[k] + root_restoring[k] != root_terminals[k]) begin
      unmatched++;
      if (unmatched <= 4)
        fail($sformatf(
             "%s: array %0d has %0d STARTs and %0d RESTORINGs, %0d terminal events",
             when,
             k,
             root_starts[k],
             root_restoring[k],
             root_terminals[k]
             ));
    end
  end
  $display(
      "[%0t] %s: root saw %0d STARTs, %0d RESTORINGs, %0d terminal events, %0d accepted back to back",
      $time, when, starts, restores, terminals, root_back_to_back);
  if (open != 0 || root_in_flight_count != 0)
    fail($sformatf("%s: %0d arrays in flight at the root", when, open));
  if (unmatched != 0) fail($sformatf("%s: %0d arrays with unmatched STARTs", when, unmatched));

  // Compare the domain counters
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    rd(dreg(d, REG_RUN_COUNT), runs);
    rd(dreg(d, REG_ABORT_COUNT), aborts);
    rd(dreg(d, REG_FAIL_COUNT), fails);
    $display(
        "domain %0d: RUN_COUNT %0d ABORT_COUNT %0d FAIL_COUNT %0d, root DONE %0d ABORTED %0d PARKED %0d failing %0d",
        d, runs, aborts, fails, root_done[d], root_aborted[d], root_parked[d], root_failed[d]);
    if (runs !== root_done[d])
      fail($sformatf(
           "%s: domain %0d RUN_COUNT %0d, %0d DONE at the root", when, d, runs, root_done[d]));
    if (aborts !== root_aborted[d] + root_parked[d])
      fail($sformatf(
           "%s: domain %0d ABORT_COUNT %0d, %0d ABORTED and %0d PARKED at the root",
           when,
           d,
           aborts,
           root_aborted[d],
           root_parked[d]
           ));
    if (fails !== root_failed[d])
      fail($sformatf(
           "%s: domain %0d FAIL_COUNT %0d, %0d failing at the root", when, d, fails, root_failed[d]
           ));
    host.check(dreg(d, REG_DSTATUS), 32'h0, '1, $sformatf("%s DSTATUS", when));
  end

  // Check the global in-flight state
  big_check_vector(REG_ARRAY_INFLIGHT, '0, $sformatf("%s ARRAY_INFLIGHT", when));
  host.check(greg(REG_STATUS), 32'h0, '1, $sformatf("%s STATUS", when));
endtask

function automatic longint unsigned big_root_starts();
  longint unsigned sum = 0;
  foreach (root_starts[k]) sum += root_starts[k];
  return sum;
endfunction

function automatic longint unsigned big_root_cause(obm_cause_e cause);
  longint unsigned sum = 0;
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) sum += root_cause[d][cause];
  return sum;
endfunction

function automatic longint unsigned big_root_soft();
  return big_root_cause(CAUSE_SOFT);
endfunction

// Write word 0 of every array in one cycle. Every idle master takes one write to it on the
// same edge and presents it in the next cycle. Every active run with a clean map then aborts at
// once, so the events of up to 16 leaves meet in the tree.
task automatic big_write_all();
  @(negedge clk);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    traffic[k] = make_traffic(TRAFFIC_HOLD, 1000, 1000, 1000, 0);
  @(negedge clk);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = TRAFFIC_NONE;
  cycles(2);
endtask

// Disable with every slot taken, in turn by the global, the domain and the array enables, and by
// the global enable right after a mission write to every array
task automatic big_disable();
  int unsigned rounds = 8;
  int unsigned dirty_total = 0;
  string kinds[4] = '{
      "global ENABLE",
      "every DCTRL.ENABLE",
      "every ARRAY_EN bit",
      "global ENABLE after a write to every array"
  };
  void'($value$plusargs("rounds=%d", rounds));

  start_clean();
  wait_settled();
  big_snapshot();
  root_clear();
  root_cap  = 16;
  cap_limit = 16;

  // Start mission traffic with writes on every fifth array
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    if (k % 5 == 2) traffic[k] = make_traffic(TRAFFIC_HOLD, 100, 30);
    else if (k % 7 == 3) traffic[k] = make_traffic(TRAFFIC_BURST, 20, 0, 0, 0, 16);
    else traffic[k] = make_traffic(TRAFFIC_HOLD, 250);
  end

  // Configure every domain with saturated demand
  big_write_vector(REG_ARRAY_EN, big_all());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, d % 2, d + 1, 8));
  end

  for (int round = 0; round < rounds; round++) begin
    int unsigned kind = round % 4;
    int unsigned dirty = 0;
    int unsigned dwell = 300 + $urandom % 2500;
    longint unsigned soft_before = big_root_soft();
    longint unsigned write_before = big_root_cause(CAUSE_MISSION_WRITE);
    int unsigned adjacent_before = root_back_to_back;
    longint unsigned disable_cycle;
    obm_sys_traffic_t saved[NUM_ARRAYS];
    big_vector_t in_flight;
    logic [31:0] status;

    // Fill every slot, then let the runs drift apart. Before the write to every array the masters
    // are idle and the runs young, so that most maps are still clean.
    if (kind == 3) begin
      for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
        saved[k]   = traffic[k];
        traffic[k] = TRAFFIC_NONE;
      end
      cycles(40);
      dwell = 0;
    end
    wr(greg(REG_CTRL), ctrl_value(1, 16));
    big_wait_in_flight(16, 5000, "slots filling");
    cycles(dwell);
    big_wait_in_flight(16, 2000, "slots full before the disable");
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) if (big_raw_mismatches(k, 0) != 0) dirty++;
    dirty_total += dirty;
    if (kind == 3) big_write_all();

    // Disable
    disable_cycle = cycle;
    case (kind)
      0: wr(greg(REG_CTRL), ctrl_value(0, 16));
      1:
      for (int d = 0; d < OBM_NUM_DOMAINS; d++)
      wr(dreg(d, REG_DCTRL), dctrl_value(0, d % 2, d + 1, 8));
      2: big_write_vector(REG_ARRAY_EN, '0);
      default: wr(greg(REG_CTRL), ctrl_value(0, 16));
    endcase
    big_wait_in_flight(0, 20000, "drain after the disable");
    $display(
        "[%0t] round %0d: %s cleared with 16 in flight, %0d dirty maps, %0d soft and %0d mission-write aborts, %0d events back to back, drained in %0d cycles",
        $time, round, kinds[kind], dirty, big_root_soft() - soft_before, big_root_cause(
        CAUSE_MISSION_WRITE) - write_before, root_back_to_back - adjacent_before,
        cycle - disable_cycle);

    // Check that nothing starts while disabled
    cycles(200);
    big_read_vector(REG_ARRAY_INFLIGHT, in_flight);
    if (in_flight != 0) fail($sformatf("arrays %032h in flight while disabled", in_flight));
    if (kind != 3 && big_root_soft() == soft_before) fail("no soft abort after the disable");
    if (kind == 3 && big_root_cause(CAUSE_MISSION_WRITE) == write_before)
      fail("no mission-write abort after the write to every array");
    big_check_root($sformatf("round %0d", round));
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
      if (status[1:0] != 2'd0)
        fail($sformatf("array %0d STATE %0d after the drain", k, status[1:0]));
    end
    big_check_memory($sformatf("round %0d", round));

    // Enable again for the next round
    case (kind)
      1:
      for (int d = 0; d < OBM_NUM_DOMAINS; d++)
      wr(dreg(d, REG_DCTRL), dctrl_value(1, d % 2, d + 1, 8));
      2: big_write_vector(REG_ARRAY_EN, big_all());
      3: for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = saved[k];
      default: ;
    endcase
  end

  $display(
      "at most %0d in flight at the root, %0d STARTs, %0d events back to back, %0d dirty maps at the disables",
      root_max_in_flight, big_root_starts(), root_back_to_back, dirty_total);
  if (root_max_in_flight != 16)
    fail($sformatf("at most %0d in flight, 16 expected", root_max_in_flight));
  if (dirty_total == 0) fail("no dirty map at any disable");
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = TRAFFIC_NONE;
endtask

// Fail masks the reference model predicts for the next run of each faulty array
task automatic big_predict(int unsigned faulty[], bit extended[], output logic [7:0] masks[]);
  masks = new[faulty.size()];
  foreach (faulty[i]) begin
    obm_tb_pkg::run_result result;
    result   = obm_tb_pkg::trsmarch_model::run(obm_tb_pkg::rams[faulty[i]].clone(), extended[i]);
    masks[i] = result.fail_mask;
    if (masks[i] == 0) fail($sformatf("model predicts no fail on faulty array %0d", faulty[i]));
  end
endtask

// Status words, due and in-flight vectors and the fail log against the models
task automatic big_status();
  int unsigned faulty[] = '{8, 31, 53, 70, 26, 57};
  int unsigned writers[] = '{1, 9, 127, 3, 62};
  int unsigned starve_limit[OBM_NUM_DOMAINS] = '{8, 8, 8, 0, 20, 4, 2, 8};
  int unsigned fault_rounds = 3;
  bit extended[];
  logic [7:0] masks[][];
  big_vector_t faulty_set = big_set(faulty);
  big_vector_t writer_set = big_set(writers);
  big_vector_t in_flight;
  big_vector_t predicted;
  big_vector_t due;
  logic [31:0] data;
  logic [31:0] status;
  longint unsigned sum;
  longint unsigned start;
  obm_tb_pkg::obm_sched_model model;
  int unsigned counts[OBM_NUM_DOMAINS];
  int unsigned weights[OBM_NUM_DOMAINS] = '{4, 1, 3, 2, 3, 2, 1, 1};

  start_clean();
  wait_settled();
  big_snapshot();
  root_clear();
  root_cap = 16;

  // Inject faults on arrays without mission traffic, start reads on the others
  extended = new[faulty.size()];
  masks = new[fault_rounds];
  foreach (faulty[i]) begin
    obm_tb_pkg::fault_t fault;
    int unsigned k = faulty[i];
    fault = '{
        kind: obm_tb_pkg::F_SAF,
        vword: (DEPTH[k] * (i + 1)) / 8,
        vbit: (3 * i) % WIDTH[k],
        aword: 0,
        abit: 0,
        avalue: 0,
        vvalue: i % 2,
        sense: 0,
        on_read: 0
    };
    obm_tb_pkg::rams[k].inject(fault);
    big_truth[k][fault.vword] = obm_tb_pkg::rams[k].mem[fault.vword];
    extended[i] = DOMAIN[k] % 2;
    $display("array %0d (domain %0d, %0d x %0d): %s", k, DOMAIN[k], DEPTH[k], WIDTH[k],
             obm_tb_pkg::fault_name(fault));
  end
  big_predict(faulty, extended, masks[0]);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    if (!faulty_set[k] && !writer_set[k]) traffic[k] = make_traffic(TRAFFIC_HOLD, 100);

  // Make every array due once
  big_write_vector(REG_ARRAY_EN, big_all());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'hFFFF_FFFF);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, d % 2, weights[d], starve_limit[d]));
    wr(dreg(d, REG_IRQ_ENABLE), d % 3 == 0 ? 32'h1 : 32'h3);
  end
  big_write_vector(REG_ARRAY_DUE, big_all());
  big_check_vector(REG_ARRAY_DUE, big_all(), "ARRAY_DUE before the enable");
  big_check_vector(REG_ARRAY_INFLIGHT, '0, "ARRAY_INFLIGHT before the enable");

  // Compare the first sixteen decisions with the scheduler model
  model = new(NUM_ARRAYS, DEPTH, DOMAIN);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    model.weight[d] = weights[d];
    model.domain_enable[d] = 1'b1;
  end
  model.cap = 16;
  model.run_saturated(300);
  start = cycle;
  wr(greg(REG_CTRL), ctrl_value(1, 16));
  cycles(300);
  host.check(greg(REG_STATUS), 32'd16, '1, "STATUS with every slot taken");
  big_read_vector(REG_ARRAY_INFLIGHT, in_flight);
  big_read_vector(REG_ARRAY_DUE, due);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    rd(dreg(d, REG_DSTATUS), data);
    counts[d] = data;
    if (big_count(in_flight & big_domain(d)) != data)
      fail($sformatf(
           "domain %0d DSTATUS %0d with %0d of its arrays in flight",
           d,
           data,
           big_count(
               in_flight & big_domain(d)
           )
           ));
    if (int'(data) - int'(model.domain_in_flight(
            d
        )) > 1 || int'(model.domain_in_flight(
            d
        )) - int'(data) > 1)
      fail($sformatf(
           "domain %0d has %0d in flight, the model %0d", d, data, model.domain_in_flight(d)));
    $display("domain %0d weight %0d: %0d in flight, model %0d", d, weights[d], data,
             model.domain_in_flight(d));
  end
  if (due !== (big_all() & ~in_flight))
    fail($sformatf("ARRAY_DUE %032h with %032h in flight", due, in_flight));

  // Which arrays, by the model's array pointer rule. The pointers keep the model's reset value
  // of 0, so array 0 comes last in the first round of its domain.
  model = new(NUM_ARRAYS, DEPTH, DOMAIN);
  foreach (model.due[k]) model.due[k] = 1'b1;
  predicted = '0;
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    for (int unsigned n = 0; n < counts[d]; n++) begin
      int k = model.pick_array(d);
      if (k < 0) break;
      model.in_flight[k] = 1'b1;
      model.array_pointer[d] = k;
      predicted[k] = 1'b1;
    end
  end
  $display("in flight %032h, model %032h", in_flight, predicted);
  if (in_flight !== predicted)
    fail($sformatf("in flight %032h, the model picks %032h", in_flight, predicted));
  for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    host.check(greg(REG_ARRAY_STATUS + 12'(4 * k)), big_status_word(
               k, in_flight[k] ? 2'd1 : 2'd0, 2'd0, 3'd0, 8'h0, 1'b0, 0), '1,
               "ARRAY_STATUS with every slot taken");
  if (cycle - start > 18 * 64) fail("slot snapshot too slow, a run may have ended in it");

  // Abort every run of the writers by mission writes from here on
  foreach (writers[i]) traffic[writers[i]] = make_traffic(TRAFFIC_HOLD, 100, 1000);
  start = cycle;
  do begin
    cycles(1000);
    big_counter_sum(REG_RUN_COUNT, sum);
  end while (sum < NUM_ARRAYS - writers.size() && cycle - start < 200_000);
  $display("[%0t] %0d runs done after %0d cycles", $time, sum, cycle - start);
  if (sum != NUM_ARRAYS - writers.size())
    fail($sformatf("%0d runs done, %0d expected", sum, NUM_ARRAYS - writers.size()));

  // Run the faulty arrays alone until the log overflows
  for (int round = 1; round < fault_rounds; round++) begin
    longint unsigned target;
    big_predict(faulty, extended, masks[round]);
    big_counter_sum(REG_RUN_COUNT, sum);
    target = sum + faulty.size();
    big_write_vector(REG_ARRAY_DUE, faulty_set);
    start = cycle;
    do begin
      cycles(500);
      big_counter_sum(REG_RUN_COUNT, sum);
    end while (sum < target && cycle - start < 50_000);
    if (sum != target)
      fail($sformatf("fault round %0d: %0d runs, %0d expected", round, sum, target));
  end

  // Freeze the writers by their enables, then stop their traffic
  big_write_vector(REG_ARRAY_EN, big_all() & ~writer_set);
  big_wait_in_flight(0, 20000, "writers leave flight");
  foreach (writers[i]) traffic[writers[i]] = TRAFFIC_NONE;
  cycles(20);

  // Check the status of every array
  big_read_vector(REG_ARRAY_DUE, due);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    logic [31:0] expected;
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
    if (writer_set[k]) begin
      int unsigned aborts;
      int unsigned d = DOMAIN[k];
      rd(dreg(d, REG_ABORT_COUNT), data);
      aborts = data;
      if (root_terminals[k] != aborts)
        fail($sformatf(
             "array %0d: %0d terminal events at the root, ABORT_COUNT %0d",
             k,
             root_terminals[k],
             aborts
             ));
      if (aborts < 2) fail($sformatf("writer %0d aborted only %0d times", k, aborts));
      expected = big_status_word(
          k,
          2'd0,
          2'd3,
          status[6:4],
          8'h0,
          starve_limit[d] != 0 && aborts >= starve_limit[d],
          aborts
      );
      if (!(status[6:4] inside {CAUSE_MISSION_WRITE, CAUSE_SOFT}))
        fail($sformatf("writer %0d abort cause %0d", k, status[6:4]));
      if (due[k] != (status[6:4] == CAUSE_MISSION_WRITE))
        fail($sformatf("writer %0d due %0d after an abort with cause %0d", k, due[k], status[6:4]));
      $display("writer %0d (domain %0d, STARVE_LIMIT %0d): %0d aborts, ARRAY_STATUS %08h", k, d,
               starve_limit[d], aborts, status);
    end else if (faulty_set[k]) begin
      int i = 0;
      while (faulty[i] != k) i++;
      expected = big_status_word(k, 2'd0, 2'd2, 3'd0, masks[fault_rounds-1][i], 1'b0, 0);
    end else begin
      expected = big_status_word(k, 2'd0, 2'd1, 3'd0, 8'h0, 1'b0, 0);
      if (due[k]) fail($sformatf("array %0d due after its run", k));
    end
    if (status !== expected)
      fail($sformatf("array %0d ARRAY_STATUS %08h, %08h expected", k, status, expected));
  end
  big_check_vector(REG_ARRAY_INFLIGHT, '0, "ARRAY_INFLIGHT at the end");
  if ((due & ~writer_set) != 0) fail($sformatf("ARRAY_DUE %032h at the end", due));

  // Check the domain counters and interrupts
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    int unsigned runs = big_count(
        big_domain(d) & ~writer_set
    ) + (fault_rounds - 1) * big_count(
        big_domain(d) & faulty_set
    );
    int unsigned fails = fault_rounds * big_count(big_domain(d) & faulty_set);
    bit starved = 1'b0;
    logic [31:0] irq_status;
    foreach (writers[i]) begin
      if (DOMAIN[writers[i]] != d) continue;
      rd(dreg(d, REG_ABORT_COUNT), data);
      starved = starve_limit[d] != 0 && data >= starve_limit[d];
    end
    host.check(dreg(d, REG_RUN_COUNT), runs, '1, "RUN_COUNT");
    host.check(dreg(d, REG_FAIL_COUNT), fails, '1, "FAIL_COUNT");
    irq_status = {30'h0, starved, fails != 0};
    host.check(dreg(d, REG_IRQ_STATUS), irq_status, '1, "IRQ_STATUS");
    if (irq[d] !== ((irq_status & (d % 3 == 0 ? 32'h1 : 32'h3)) != 0))
      fail($sformatf("irq_o[%0d] %b with IRQ_STATUS %0h", d, irq[d], irq_status));
  end
  big_check_root("after the status checks");

  // Pop the log, the rounds in order and the last one cut at the depth
  rd(greg(REG_LOG_STATUS), status);
  if (status !== {23'h0, 1'b1, 3'h0, 5'(FAIL_LOG_DEPTH)})
    fail($sformatf("LOG_STATUS %08h, full with OVERFLOW expected", status));
  begin
    logic [31:0] previous = 0;
    bit seen[int];
    for (int n = 0; n < FAIL_LOG_DEPTH; n++) begin
      int round = n / faulty.size();
      int i = -1;
      logic [31:0] entry;
      logic [31:0] stamp;
      if (n % faulty.size() == 0) seen.delete();
      rd(greg(REG_LOG_ENTRY0), entry);
      rd(greg(REG_LOG_ENTRY1), stamp);
      foreach (faulty[j]) if (entry[6:0] == faulty[j]) i = j;
      if (i < 0 || seen.exists(i)) begin
        fail(
            $sformatf(
            "log entry %0d (round %0d) %08h names no faulty array of the round", n, round + 1, entry
            ));
      end else begin
        seen[i] = 1;
        if (entry !== big_log_word(faulty[i], masks[round][i]))
          fail($sformatf(
               "log entry %0d %08h, %08h expected",
               n,
               entry,
               big_log_word(
                   faulty[i], masks[round][i]
               )
               ));
      end
      if (n > 0 && stamp <= previous)
        fail($sformatf("log entry %0d stamped %0d after %0d", n, stamp, previous));
      previous = stamp;
      wr(greg(REG_LOG_POP), 32'h1);
    end
  end
  host.check(greg(REG_LOG_STATUS), 32'h100, '1, "LOG_STATUS after popping every entry");
  host.check(greg(REG_LOG_ENTRY0), 32'h0, 32'h8000_0000, "LOG_ENTRY0 VALID when empty");
  wr(greg(REG_LOG_STATUS), 32'h100);
  host.check(greg(REG_LOG_STATUS), 32'h0, '1, "LOG_STATUS after clearing OVERFLOW");

  foreach (faulty[i]) obm_tb_pkg::rams[faulty[i]].clear_faults();
  wr(greg(REG_CTRL), ctrl_value(0, 16));
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = TRAFFIC_NONE;
  big_check_memory("end of the status test");
endtask

localparam int unsigned BIG_RESET_TARGETS = 2;
// Targets wrap on the smaller builds, which include this file but never run its tests
localparam int unsigned BIG_RESET_TARGET[BIG_RESET_TARGETS] = '{8 % NUM_ARRAYS, 124 % NUM_ARRAYS};

// Mission reset of one array in mid-run with a dirty map, a write in the first cycle after it
task automatic big_mission_reset_one(int unsigned target_index);
  int unsigned k = BIG_RESET_TARGET[target_index];
  int unsigned d = DOMAIN[k];
  int unsigned address = DEPTH[k] / 3;
  obm_tb_pkg::word_t value;
  big_vector_t others_before;
  big_vector_t others_after;
  logic [31:0] status;
  logic [31:0] stamp_before;
  logic [31:0] stamp_after;
  longint unsigned writes;
  longint unsigned start;
  int unsigned dirty;
  int unsigned reset_aborts = 0;
  int unsigned reset_aborts_after = 0;
  int unsigned terminals = root_terminals[k];
  obm_sys_traffic_t saved = traffic[k];

  $display("[%0t] mission reset of array %0d (domain %0d, %0d x %0d)", $time, k, d, DEPTH[k],
           WIDTH[k]);

  // Start a run and wait until half of M1 scan2 is written back
  wr(greg(REG_ARRAY_DUE + 12'(4 * (k / 32))), 32'h1 << (k % 32));
  start = cycle;
  do begin
    cycles(10);
    rd(greg(REG_ARRAY_INFLIGHT + 12'(4 * (k / 32))), status);
  end while (!status[k%32] && cycle - start < 20000);
  if (!status[k%32]) fail($sformatf("array %0d never started", k));
  writes = obm_tb_pkg::rams[k].writes;
  start  = cycle;
  while (obm_tb_pkg::rams[k].writes < writes + DEPTH[k] / 2 && cycle - start < 20000) cycles(1);
  dirty = big_raw_mismatches(k, 0);
  big_read_vector(REG_ARRAY_INFLIGHT, others_before);
  others_before[k] = 1'b0;
  rd(greg(REG_TIMESTAMP), stamp_before);
  for (int e = 0; e < OBM_NUM_DOMAINS; e++) reset_aborts += root_cause[e][CAUSE_MISSION_RESET];
  $display("[%0t] array %0d has %0d complemented words, %0d other arrays in flight", $time, k,
           dirty, big_count(others_before));
  if (dirty == 0) fail("no dirty map at the mission reset");

  // Reset: ready low throughout, rvalid low from the second cycle, no RAM write. The raw words
  // at the reset become the true ones, because the map is cleared.
  @(negedge clk);
  mission_rst_n[k] = 1'b0;
  for (int a = 0; a < int'(DEPTH[k]); a++) big_truth[k][a] = obm_tb_pkg::rams[k].mem[a];
  writes = obm_tb_pkg::rams[k].writes;
  @(negedge clk);
  traffic[k] = TRAFFIC_NONE;

  // Queue a write, which the master presents from the next reset cycle on
  value = ~big_truth[k][address] & obm_tb_pkg::rams[k].mask;
  mission_access(k, 1'b1, address, OBM_MAX_WIDTH'(value));
  for (int i = 0; i < 4; i++) begin
    #(HALF_PERIOD - 1);
    if (m_ready[k] !== 1'b0)
      fail($sformatf("m_ready_o[%0d] %b in reset cycle %0d", k, m_ready[k], i + 2));
    if (m_rvalid[k] !== 1'b0)
      fail($sformatf("m_rvalid_o[%0d] %b in reset cycle %0d", k, m_rvalid[k], i + 2));
    @(negedge clk);
  end
  if (obm_tb_pkg::rams[k].writes != writes) fail("RAM written during the mission reset");

  // Check that the write is on the bus in the first cycle after release, accepted in the second
  mission_rst_n[k] = 1'b1;
  #(HALF_PERIOD - 1);
  if (m_req[k] !== 1'b1 || m_we[k] !== 1'b1 ||
      m_addr[k*OBM_ADDR_W+:OBM_ADDR_W] !== OBM_ADDR_W'(address))
    fail($sformatf("no write to word %0d on the bus in the first cycle after reset", address));
  if (m_ready[k] !== 1'b0)
    fail($sformatf("m_ready_o[%0d] %b in the first cycle after reset", k, m_ready[k]));
  @(negedge clk);
  #(HALF_PERIOD - 1);
  if (m_ready[k] !== 1'b1)
    fail($sformatf("m_ready_o[%0d] %b in the second cycle after reset", k, m_ready[k]));
  @(negedge clk);
  if (obm_tb_pkg::rams[k].writes != writes + 1)
    fail($sformatf(
         "%0d RAM writes around the release, only the mission write expected",
         obm_tb_pkg::rams[k].writes - writes
         ));
  if (big_truth[k][address] != value || obm_tb_pkg::rams[k].mem[address] != value)
    fail($sformatf(
         "word %0d holds %h after the write of %h", address, obm_tb_pkg::rams[k].mem[address], value
         ));
  traffic[k] = saved;

  // Check that no write-back from before the reset reaches the RAM
  cycles(100);
  if (big_raw_mismatches(k, 1) != 0)
    fail($sformatf("array %0d changed after its mission reset", k));

  // Check that the array alone ended, with cause mission reset
  rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
  if (status !== big_status_word(k, 2'd0, 2'd3, CAUSE_MISSION_RESET, 8'h0, 1'b0, 1))
    fail($sformatf("array %0d ARRAY_STATUS %08h after its mission reset", k, status));
  rd(greg(REG_ARRAY_DUE + 12'(4 * (k / 32))), status);
  if (status[k%32]) fail("due bit set by the mission reset abort");
  if (root_terminals[k] != terminals + 1)
    fail($sformatf("%0d terminal events of array %0d", root_terminals[k] - terminals, k));
  for (int e = 0; e < OBM_NUM_DOMAINS; e++)
    reset_aborts_after += root_cause[e][CAUSE_MISSION_RESET];
  if (reset_aborts_after != reset_aborts + 1)
    fail($sformatf(
         "%0d aborts with cause mission reset, one expected", reset_aborts_after - reset_aborts));

  // Check that the other arrays carry on
  big_read_vector(REG_ARRAY_INFLIGHT, others_after);
  rd(greg(REG_TIMESTAMP), stamp_after);
  if (stamp_after <= stamp_before)
    fail($sformatf("TIMESTAMP %0d then %0d", stamp_before, stamp_after));
  host.check(greg(REG_STATUS), 32'h0, 32'h100, "SETTLING after a mission reset");
  for (int unsigned j = 0; j < NUM_ARRAYS; j++) begin
    if (!others_before[j] || others_after[j]) continue;
    rd(greg(REG_ARRAY_STATUS + 12'(4 * j)), status);
    if (status[3:2] != 2'd1 && !(status[3:2] == 2'd3 && status[6:4] == CAUSE_MISSION_WRITE))
      fail($sformatf("array %0d, in flight at the reset, ended with ARRAY_STATUS %08h", j, status));
  end

  // Run the array again over the contents left by the reset
  start = cycle;
  wr(greg(REG_ARRAY_DUE + 12'(4 * (k / 32))), 32'h1 << (k % 32));
  do begin
    cycles(200);
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
  end while (status[3:2] == 2'd3 && cycle - start < 40 * DEPTH[k] + 20000);
  if (status[3:0] != 4'b0100 || status[19:8] != 0)
    fail($sformatf("array %0d ARRAY_STATUS %08h after the run that follows its reset", k, status));
endtask

task automatic big_mission_reset();
  big_vector_t targets = '0;
  big_vector_t writer_set = '0;
  longint unsigned runs_before;
  longint unsigned runs_after;
  logic [31:0] status;

  start_clean();
  wait_settled();
  big_snapshot();
  root_clear();
  root_cap = 16;
  foreach (BIG_RESET_TARGET[i]) targets[BIG_RESET_TARGET[i]] = 1'b1;

  // Start reads everywhere and writes that abort runs on every sixteenth array
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    if (k % 16 == 5 && !targets[k]) begin
      traffic[k] = make_traffic(TRAFFIC_HOLD, 100, 20);
      writer_set[k] = 1'b1;
    end else begin
      traffic[k] = make_traffic(TRAFFIC_HOLD, 300);
    end
  end

  // Run continuously, the targets' domains on ARRAY_DUE alone
  big_write_vector(REG_ARRAY_EN, big_all());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    bit manual = 1'b0;
    foreach (BIG_RESET_TARGET[i]) if (DOMAIN[BIG_RESET_TARGET[i]] == d) manual = 1'b1;
    wr(dreg(d, REG_PERIOD), manual ? 32'hFFFF_FFFF : 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, d % 2, 1, 8));
    if (manual) big_write_vector(REG_ARRAY_DUE, big_domain(d) & ~targets);
  end
  wr(greg(REG_CTRL), ctrl_value(1, 16));
  cycles(3000);

  for (int i = 0; i < BIG_RESET_TARGETS; i++) begin
    big_counter_sum(REG_RUN_COUNT, runs_before);
    big_mission_reset_one(i);
    cycles(2000);
    big_counter_sum(REG_RUN_COUNT, runs_after);
    $display("[%0t] %0d runs done since the reset began", $time, runs_after - runs_before);
    if (runs_after <= runs_before + 1) fail("runs of the other arrays stopped after the reset");
  end

  // Drain, then check every START and every word
  quiesce();
  big_check_root("after the mission resets");
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
    if (targets[k]) continue;
    if (status[6:4] == CAUSE_MISSION_RESET)
      fail($sformatf("array %0d ARRAY_STATUS %08h names a mission reset", k, status));
    if (!writer_set[k] && status[3:2] inside {2'd2, 2'd3} && status[6:4] != CAUSE_SOFT)
      fail($sformatf("array %0d ARRAY_STATUS %08h", k, status));
  end
  big_check_memory("after the mission resets");
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = TRAFFIC_NONE;
endtask

task automatic run_big_test(string name, output bit known);
  known = 1'b1;
  if (!build_is_full(BUILD)) begin
    fail($sformatf("test %s needs the full build", name));
    return;
  end
  case (name)
    "disable_all": big_disable();
    "status_all": big_status();
    "mreset_one": big_mission_reset();
    default: known = 1'b0;
  endcase
endtask
