// Run scheduler testbench

module obm_sched_tb;
  import obm_pkg::*;

  localparam int unsigned N = 32;
  localparam int unsigned ND = OBM_NUM_DOMAINS;
  localparam int unsigned PER_DOMAIN = N / ND;
  localparam int unsigned SETTLE = N + 16;
  localparam int unsigned TREE_DELAY = 3;
  localparam int unsigned FAIR_WINDOW = 2_000_000;
  localparam int unsigned WATCHDOG = 20_000_000;
  localparam logic [OBM_PERIOD_W-1:0] NEVER = '1;

  // Four arrays per domain, array a in domain a / 4
  function automatic obm_table_t make_domains();
    obm_table_t table_out = '{default: 0};
    for (int unsigned a = 0; a < N; a++) table_out[a] = a / PER_DOMAIN;
    return table_out;
  endfunction

  localparam obm_table_t TB_DOMAIN = make_domains();

  function automatic int unsigned dom(int unsigned array);
    return array / PER_DOMAIN;
  endfunction

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  obm_sched_if #(.NUM_ARRAYS(N)) cfg_if ();
  obm_evt_if evt_if ();
  obm_cmd_if cmd_if ();

  obm_scheduler #(
      .NUM_ARRAYS(N),
      .DOMAIN    (TB_DOMAIN)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .cfg   (cfg_if),
      .evt   (evt_if),
      .cmd   (cmd_if)
  );

  always #5 clk = ~clk;

  // Inputs in effect for one cycle
  typedef struct {
    bit                              rst_n;
    bit                              enable;
    int unsigned                     cap;
    int unsigned                     prescale;
    logic [ND-1:0]                   dom_enable;
    logic [ND-1:0][OBM_PERIOD_W-1:0] period;
    logic [N-1:0]                    array_en;
    logic [N-1:0]                    due_set;
    bit                              evt_valid;
    obm_evt_t                        evt;
    logic [N-1:0]                    enabled;
  } snapshot_t;

  // Model of the scheduler state the specification defines
  logic        [N-1:0] m_due;
  logic        [N-1:0] m_inflight;
  int unsigned         m_count;
  int unsigned         m_presc;
  int unsigned         m_timer        [ND];
  int unsigned         m_settle;
  logic        [N-1:0] m_expect_abort;
  int unsigned         m_abort_age    [ N];
  snapshot_t           prev;

  // Fake tiles
  typedef enum int {
    T_IDLE,
    T_RUN,
    T_ABORTING,
    T_RESTORE
  } tile_state_e;

  typedef enum int {
    OUT_DONE,
    OUT_MISSION_WRITE,
    OUT_STALLED,
    OUT_PARKED
  } outcome_e;

  typedef struct {
    int unsigned at;
    obm_cmd_t    cmd;
  } arrival_t;

  tile_state_e     t_state        [ N];
  int unsigned     t_remain       [ N];
  bit              t_waiting      [ N];
  bit              t_cancelled    [ N];
  int unsigned     t_length       [ N];
  int unsigned     t_override     [ N];
  outcome_e        t_next         [ N];
  bit              t_park         [ N];
  int unsigned     abort_permille;
  arrival_t        arrivals       [ $];
  obm_evt_t        events         [ $];

  // Statistics
  int unsigned     cycle;
  int unsigned     errors;
  bit              measuring;
  longint unsigned dom_cycles     [ND];
  int unsigned     starts_total;
  int unsigned     starts_dom     [ND];
  int unsigned     aborts_seen    [ N];
  int unsigned     starts_array   [ N];
  int unsigned     configs_seen;
  int unsigned     last_start_dom;
  int unsigned     max_count;
  int unsigned     test_failures;
  string           summary        [ $];

  // Commands and held STARTs seen by the issue-hold test
  typedef struct {
    int unsigned at;
    obm_cmd_op_e op;
    int unsigned array;
  } sent_t;

  bit              logging;
  sent_t           sent           [ $];
  int unsigned     held_cycles;

  task automatic fail(string reason);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, reason);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: obm_scheduler, stopped at cycle %0d", cycle));
  endtask

  function automatic snapshot_t take_snapshot();
    snapshot_t s;
    s.rst_n      = rst_n;
    s.enable     = cfg_if.enable;
    s.cap        = cfg_if.cap;
    s.prescale   = cfg_if.prescale;
    s.dom_enable = cfg_if.dom_enable;
    s.period     = cfg_if.dom_period;
    s.array_en   = cfg_if.array_en;
    s.due_set    = cfg_if.due_set;
    s.evt_valid  = evt_if.valid && evt_if.ready;
    s.evt        = evt_if.evt;
    s.enabled    = enabled_arrays(s);
    return s;
  endfunction

  // Arrays with all three enables set
  function automatic logic [N-1:0] enabled_arrays(const ref snapshot_t s);
    logic [N-1:0] enabled;
    for (int unsigned a = 0; a < N; a++) begin
      enabled[a] = s.enable && s.dom_enable[dom(a)] && s.array_en[a];
    end
    return enabled;
  endfunction

  function automatic obm_evt_t make_event(obm_evt_kind_e kind, int unsigned array,
                                          obm_cause_e cause);
    obm_evt_t evt;
    evt.kind       = kind;
    evt.array      = OBM_ARRAY_W'(array);
    evt.fail       = 1'b0;
    evt.cause      = cause;
    evt.fail_mask  = '0;
    evt.first_pair = CMP_S1B_S1;
    return evt;
  endfunction

  function automatic int unsigned run_length(int unsigned a);
    if (t_override[a] != 0) begin
      int unsigned length = t_override[a];
      t_override[a] = 0;
      return length;
    end
    return t_length[a] + $urandom_range(t_length[a] / 16, 0);
  endfunction

  // Check a command against the state of the cycle that issued it
  task automatic check_command(snapshot_t s);
    obm_cmd_t    c = cmd_if.cmd;
    int unsigned a = int'(c.array);
    if (!cmd_if.valid) return;
    if (logging) sent.push_back('{at: cycle, op: c.op, array: a});
    if (c.op == CMD_START) begin
      if (a >= N) begin
        fail($sformatf("START to array %0d out of range", a));
        return;
      end
      if (m_inflight[a]) fail($sformatf("START to array %0d in flight", a));
      if (m_count >= s.cap) fail($sformatf("START at count %0d with cap %0d", m_count, s.cap));
      if (!s.enabled[a]) fail($sformatf("START to array %0d while disabled", a));
      if (!m_due[a]) fail($sformatf("START to array %0d that is not due", a));
      if (m_settle != 0) fail($sformatf("START to array %0d while settling", a));
      starts_total++;
      starts_dom[dom(a)]++;
      starts_array[a]++;
      last_start_dom = dom(a);
      arrivals.push_back('{at: cycle + TREE_DELAY, cmd: c});
    end else if (c.op == CMD_ABORT) begin
      if (a >= N || !m_inflight[a]) fail($sformatf("ABORT to array %0d not in flight", a));
      if (a < N) begin
        aborts_seen[a]++;
        m_expect_abort[a] = 1'b0;
        arrivals.push_back('{at: cycle + TREE_DELAY, cmd: c});
      end
    end else if (c.op == CMD_CONFIG) begin
      configs_seen++;
    end
  endtask

  // Advance the model by the cycle described in s
  task automatic update_model(snapshot_t s);
    logic [N-1:0] start_set = '0;
    logic [N-1:0] sets = '0;
    logic [ND-1:0] expire = '0;
    logic [N-1:0] fall = '0;
    bit tick;

    if (!s.rst_n) begin
      m_due = '0;
      m_inflight = '0;
      m_count = 0;
      m_presc = 0;
      for (int unsigned d = 0; d < ND; d++) m_timer[d] = 0;
      m_settle = SETTLE;
      m_expect_abort = '0;
      return;
    end

    check_command(s);
    if (cmd_if.valid && cmd_if.cmd.op == CMD_START && cmd_if.cmd.array < N) begin
      start_set[cmd_if.cmd.array] = 1'b1;
    end

    // Prescaler and period timers
    tick = (m_presc >= s.prescale);
    m_presc = tick ? 0 : m_presc + 1;
    for (int unsigned d = 0; d < ND; d++) begin
      if (!(s.enable && s.dom_enable[d])) begin
        m_timer[d] = 0;
      end else if (tick) begin
        if (m_timer[d] >= s.period[d]) begin
          expire[d]  = 1'b1;
          m_timer[d] = 0;
        end else begin
          m_timer[d]++;
        end
      end
    end
    for (int unsigned a = 0; a < N; a++) begin
      if (expire[dom(a)] && s.array_en[a]) sets[a] = 1'b1;
    end
    sets |= s.due_set;

    // Soft disable: every array in flight that loses an enable expects an ABORT
    if (prev.rst_n) fall = prev.enabled & ~s.enabled & m_inflight;

    // Events
    if (s.evt_valid) begin
      int unsigned a = int'(s.evt.array);
      if (s.evt.kind == EVT_RESTORING) begin
        if (!m_inflight[a] && !start_set[a]) m_count++;
        m_inflight[a] = 1'b1;
      end else begin
        if (!m_inflight[a]) fail($sformatf("tb sent a terminal event for idle array %0d", a));
        else m_count--;
        m_inflight[a] = 1'b0;
        m_expect_abort[a] = 1'b0;
        if (s.evt.kind == EVT_PARKED || (s.evt.kind == EVT_ABORTED &&
            (s.evt.cause == CAUSE_MISSION_WRITE || s.evt.cause == CAUSE_STALLED))) begin
          sets[a] = 1'b1;
        end
      end
    end

    for (int unsigned a = 0; a < N; a++) begin
      if (fall[a] && !(s.evt_valid && s.evt.kind != EVT_RESTORING && s.evt.array == OBM_ARRAY_W'(a))) begin
        m_expect_abort[a] = 1'b1;
        m_abort_age[a] = 0;
      end
      if (m_expect_abort[a]) begin
        m_abort_age[a]++;
        if (m_abort_age[a] == N + 8) fail($sformatf("no ABORT for disabled array %0d", a));
      end
    end

    m_due = (m_due & ~start_set) | sets;
    m_inflight |= start_set;
    m_count += $countones(start_set);
    if (m_settle != 0) m_settle--;
  endtask

  task automatic compare_status();
    if (cfg_if.due !== m_due) begin
      fail($sformatf("due %h, model %h", cfg_if.due, m_due));
      m_due = cfg_if.due;
    end
    if (cfg_if.inflight !== m_inflight || cfg_if.inflight_count != 8'(m_count)) begin
      fail($sformatf(
           "in flight %h count %0d, model %h count %0d",
           cfg_if.inflight,
           cfg_if.inflight_count,
           m_inflight,
           m_count
           ));
      m_inflight = cfg_if.inflight;
      m_count = cfg_if.inflight_count;
    end
    if (cfg_if.settling !== (m_settle != 0)) begin
      fail($sformatf("settling %0b, model %0d cycles left", cfg_if.settling, m_settle));
    end
    for (int unsigned d = 0; d < ND; d++) begin
      int unsigned count = 0;
      for (int unsigned k = 0; k < PER_DOMAIN; k++) count += m_inflight[d*PER_DOMAIN+k];
      if (cfg_if.dom_inflight[d] != 8'(count)) begin
        fail($sformatf("domain %0d in flight %0d, model %0d", d, cfg_if.dom_inflight[d], count));
      end
    end
  endtask

  task automatic finish_tile(int unsigned a, obm_evt_kind_e kind, obm_cause_e cause);
    events.push_back(make_event(kind, a, cause));
    t_state[a] = T_IDLE;
  endtask

  // Fake tiles: commands arrive after the tree delay, runs end with one terminal event
  task automatic step_tiles();
    while (arrivals.size() != 0 && arrivals[0].at <= cycle) begin
      arrival_t    item = arrivals.pop_front();
      int unsigned a = int'(item.cmd.array);
      if (item.cmd.op == CMD_START) begin
        unique case (t_state[a])
          T_IDLE: begin
            t_state[a]  = T_RUN;
            t_remain[a] = run_length(a);
          end
          T_RESTORE: t_waiting[a] = 1'b1;
          default:   fail($sformatf("tile %0d got START while running", a));
        endcase
      end else if (item.cmd.op == CMD_ABORT) begin
        if (t_state[a] == T_RUN) begin
          t_state[a]  = T_ABORTING;
          t_remain[a] = $urandom_range(40, 1);
        end else if (t_state[a] == T_RESTORE && t_waiting[a]) begin
          t_waiting[a]   = 1'b0;
          t_cancelled[a] = 1'b1;
        end
      end
    end

    for (int unsigned a = 0; a < N; a++) begin
      if (t_state[a] == T_IDLE) continue;
      if (t_remain[a] > 0) t_remain[a]--;
      if (t_remain[a] != 0) continue;
      unique case (t_state[a])
        T_RUN: begin
          outcome_e outcome = t_next[a];
          t_next[a] = OUT_DONE;
          if (outcome == OUT_DONE && $urandom_range(999, 0) < abort_permille) begin
            outcome = ($urandom_range(1, 0) != 0) ? OUT_MISSION_WRITE : OUT_STALLED;
          end
          unique case (outcome)
            OUT_MISSION_WRITE: finish_tile(a, EVT_ABORTED, CAUSE_MISSION_WRITE);
            OUT_STALLED: finish_tile(a, EVT_ABORTED, CAUSE_STALLED);
            OUT_PARKED: finish_tile(a, EVT_PARKED, CAUSE_NONE);
            default: finish_tile(a, EVT_DONE, CAUSE_NONE);
          endcase
        end
        T_ABORTING: finish_tile(a, EVT_ABORTED, CAUSE_SOFT);
        T_RESTORE: begin
          if (t_waiting[a]) begin
            t_waiting[a] = 1'b0;
            t_state[a]   = T_RUN;
            t_remain[a]  = run_length(a);
          end else if (t_park[a]) begin
            t_park[a] = 1'b0;
            finish_tile(a, EVT_PARKED, CAUSE_NONE);
          end else if (t_cancelled[a]) begin
            t_cancelled[a] = 1'b0;
            finish_tile(a, EVT_ABORTED, CAUSE_SOFT);
          end else begin
            finish_tile(a, EVT_ABORTED, CAUSE_BIST_RESET);
          end
        end
        default: ;
      endcase
    end
  endtask

  // One cycle: model the cycle that ended, compare, then drive the next one. This runs in
  // its own process so that the many wait loops of the tests share one copy of it.
  event stepped;

  always @(negedge clk) begin : model_cycle
    snapshot_t s;
    s = take_snapshot();
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);

    update_model(s);
    prev = s;
    if (rst_n) compare_status();
    if (m_count > max_count) max_count = m_count;
    if (measuring) begin
      for (int unsigned a = 0; a < N; a++) dom_cycles[dom(a)] += m_inflight[a];
    end

    if (rst_n) step_tiles();
    cfg_if.due_set = '0;
    cfg_if.config_send = 1'b0;
    if (rst_n && events.size() != 0) begin
      evt_if.valid = 1'b1;
      evt_if.evt   = events.pop_front();
    end else begin
      evt_if.valid = 1'b0;
    end
    ->stepped;
  end

  task automatic step();
    @(stepped);
  endtask

  task automatic run_cycles(int unsigned count);
    repeat (count) step();
  endtask

  // Reset the scheduler and the tiles, then set the defaults
  task automatic reset_all();
    rst_n = 1'b0;
    cfg_if.enable = 1'b0;
    cfg_if.cap = 5'd4;
    cfg_if.age_limit = OBM_AGE_LIMIT_RESET;
    cfg_if.prescale = '0;
    cfg_if.force_en = 1'b1;
    cfg_if.force_wait = OBM_FORCE_WAIT_RESET;
    cfg_if.stall_limit = OBM_STALL_LIMIT_RESET;
    cfg_if.config_send = 1'b0;
    cfg_if.dom_enable = '0;
    cfg_if.dom_extended = '0;
    for (int unsigned d = 0; d < ND; d++) begin
      cfg_if.dom_weight[d] = OBM_WEIGHT_RESET;
      cfg_if.dom_period[d] = '0;
    end
    cfg_if.array_en = '1;
    cfg_if.due_set = '0;
    evt_if.valid = 1'b0;
    evt_if.ready = 1'b1;
    arrivals.delete();
    events.delete();
    abort_permille = 0;
    for (int unsigned a = 0; a < N; a++) begin
      t_state[a] = T_IDLE;
      t_remain[a] = 0;
      t_waiting[a] = 1'b0;
      t_cancelled[a] = 1'b0;
      t_override[a] = 0;
      t_next[a] = OUT_DONE;
      t_park[a] = 1'b0;
      t_length[a] = 18 * (64 + (a * 37) % 193);
      aborts_seen[a] = 0;
      starts_array[a] = 0;
    end
    for (int unsigned d = 0; d < ND; d++) begin
      dom_cycles[d] = 0;
      starts_dom[d] = 0;
    end
    starts_total = 0;
    configs_seen = 0;
    max_count = 0;
    measuring = 1'b0;
    run_cycles(3);
    rst_n = 1'b1;
  endtask

  task automatic begin_test(string name);
    errors = 0;
    $display("");
    $display("=== %s", name);
  endtask

  task automatic end_test(string name);
    string line;
    line = $sformatf("%-22s %s (%0d errors)", name, errors == 0 ? "passed" : "FAILED", errors);
    if (errors != 0) test_failures++;
    summary.push_back(line);
    $display("%s", line);
  endtask

  // Wait until the model shows no array in flight
  task automatic drain(int unsigned limit);
    int unsigned waited = 0;
    while (m_count != 0 || events.size() != 0) begin
      step();
      waited++;
      if (waited > limit) begin
        fail($sformatf("%0d arrays still in flight after %0d cycles", m_count, limit));
        break;
      end
    end
  endtask

  // Print shares of in-flight cycles beside the weight shares
  task automatic report_shares(int unsigned weights[ND], logic [ND-1:0] used, int unsigned window);
    longint unsigned total = 0;
    int unsigned     weight_sum = 0;
    real             worst = 0.0;
    for (int unsigned d = 0; d < ND; d++) begin
      if (!used[d]) continue;
      total += dom_cycles[d];
      weight_sum += weights[d];
    end
    $display("  domain weight target%% measured%% delta  starts");
    for (int unsigned d = 0; d < ND; d++) begin
      real target;
      real share;
      if (!used[d]) continue;
      target = 100.0 * weights[d] / weight_sum;
      share  = (total == 0) ? 0.0 : 100.0 * dom_cycles[d] / total;
      if ((share - target > worst) || (target - share > worst)) begin
        worst = (share > target) ? share - target : target - share;
      end
      $display("  %6d %6d %8.2f %9.2f %6.2f %6d", d, weights[d], target, share, share - target,
               starts_dom[d]);
    end
    $display(
        "  in-flight slot use %0.1f%% of cap over %0d cycles, worst delta %0.2f points (limit 5)",
        100.0 * total / (real'(window) * cfg_if.cap), window, worst);
    if (worst > 5.0) fail($sformatf("share off its weight by %0.2f points", worst));
  endtask

  // Saturated demand on every domain for one window
  task automatic fairness(string name, int unsigned weights[ND], int unsigned long_domain);
    begin_test(name);
    reset_all();
    for (int unsigned d = 0; d < ND; d++) cfg_if.dom_weight[d] = OBM_WEIGHT_W'(weights[d]);
    if (long_domain < ND) begin
      for (int unsigned k = 0; k < PER_DOMAIN; k++) t_length[long_domain*PER_DOMAIN+k] = 18 * 256;
    end
    cfg_if.cap = 5'd4;
    cfg_if.dom_enable = '1;
    cfg_if.enable = 1'b1;
    measuring = 1'b1;
    for (int unsigned part = 1; part <= 4; part++) begin
      run_cycles(FAIR_WINDOW / 4);
      $display("  %0d cycles, %0d starts", part * FAIR_WINDOW / 4, starts_total);
    end
    measuring = 1'b0;
    report_shares(weights, '1, FAIR_WINDOW);
    cfg_if.enable = 1'b0;
    drain(20000);
    end_test(name);
  endtask

  // Due bit: START clears, expiry in flight sets, retry causes set, soft abort does not
  task automatic test_due_rule();
    int unsigned starts_expected;
    int unsigned waited;
    bit          seen_due_in_flight;
    begin_test("due_rule");
    reset_all();
    cfg_if.array_en = 32'h1;
    cfg_if.dom_period[0] = NEVER;
    cfg_if.dom_enable = 8'h01;
    cfg_if.enable = 1'b1;
    t_length[0] = 400;
    run_cycles(SETTLE + 4);

    $display("  software due, START clears the due bit");
    cfg_if.due_set  = 32'h1;
    starts_expected = 1;
    wait_start(0, starts_expected);
    if (cfg_if.due[0]) fail("due bit still set after START");

    $display("  period expiry while in flight sets due, no second START");
    cfg_if.dom_period[0] = 32'd20;
    seen_due_in_flight = 1'b0;
    waited = 0;
    while (!(cfg_if.due[0] && cfg_if.inflight[0]) && waited < 100) begin
      step();
      waited++;
    end
    if (cfg_if.due[0] && cfg_if.inflight[0]) seen_due_in_flight = 1'b1;
    cfg_if.dom_period[0] = NEVER;
    if (!seen_due_in_flight) fail("expiry in flight did not set the due bit");
    starts_expected++;
    wait_start(0, starts_expected);
    if (starts_array[0] != starts_expected) fail("second START while in flight");

    $display("  mission-write, stalled and parked endings make the array due again");
    t_next[0] = OUT_MISSION_WRITE;
    starts_expected++;
    wait_start(0, starts_expected);
    t_next[0] = OUT_STALLED;
    starts_expected++;
    wait_start(0, starts_expected);
    t_next[0] = OUT_PARKED;
    starts_expected++;
    wait_start(0, starts_expected);
    wait_idle(0);
    run_cycles(200);
    if (cfg_if.due[0] || starts_array[0] != starts_expected) begin
      fail($sformatf(
           "DONE left due %0b, %0d starts, expected %0d",
           cfg_if.due[0],
           starts_array[0],
           starts_expected
           ));
    end

    $display("  soft abort leaves the array not due");
    cfg_if.due_set = 32'h1;
    starts_expected++;
    wait_start(0, starts_expected);
    run_cycles(20);
    cfg_if.array_en = '0;
    wait_idle(0);
    cfg_if.array_en = 32'h1;
    run_cycles(200);
    if (aborts_seen[0] != 1) fail($sformatf("%0d ABORTs, expected 1", aborts_seen[0]));
    if (cfg_if.due[0] || starts_array[0] != starts_expected) fail("soft abort made the array due");
    $display("  %0d STARTs, %0d ABORT", starts_array[0], aborts_seen[0]);
    end_test("due_rule");
  endtask

  task automatic wait_start(int unsigned a, int unsigned count);
    int unsigned waited = 0;
    while (starts_array[a] < count) begin
      step();
      waited++;
      if (waited > 2_000_000) begin
        fail($sformatf("array %0d start %0d not seen", a, count));
        return;
      end
    end
  endtask

  task automatic wait_idle(int unsigned a);
    int unsigned waited = 0;
    while (!(m_inflight[a] == 1'b0 && t_state[a] == T_IDLE && events.size() == 0)) begin
      step();
      waited++;
      if (waited > 20000) begin
        fail($sformatf("array %0d did not finish", a));
        return;
      end
    end
  endtask

  // DR-5: periods shorter than a run, random aborts, then a full drain
  task automatic test_short_period();
    begin_test("dr5_short_period");
    reset_all();
    for (int unsigned d = 0; d < ND; d++) cfg_if.dom_period[d] = 32'(7 + 5 * d);
    cfg_if.prescale = 16'd3;
    cfg_if.cap = 5'd6;
    abort_permille = 150;
    cfg_if.dom_enable = '1;
    cfg_if.enable = 1'b1;
    for (int unsigned part = 0; part < 3; part++) begin
      run_cycles(100000);
      $display("  %0d cycles: %0d starts, most in flight %0d", (part + 1) * 100000, starts_total,
               max_count);
      cfg_if.cap = 5'(3 + 5 * part);
    end
    cfg_if.enable = 1'b0;
    drain(20000);
    run_cycles(50);
    if (cfg_if.inflight_count != 0) fail("cap slot leaked");
    $display("  drained: in-flight count %0d", cfg_if.inflight_count);
    end_test("dr5_short_period");
  endtask

  // DR-7: an enable falls in every cycle of a decision
  task automatic test_disable_in_decision();
    int unsigned started_before = 0;
    int unsigned blocked = 0;
    begin_test("dr7_disable_in_decision");
    for (int unsigned kind = 0; kind < 3; kind++) begin
      for (int unsigned delay = 0; delay < 14; delay++) begin
        reset_all();
        cfg_if.dom_period[2] = NEVER;
        cfg_if.dom_enable = 8'h04;
        cfg_if.enable = 1'b1;
        t_length[9] = 300;
        run_cycles(SETTLE + 2);
        cfg_if.due_set = 32'(1) << 9;
        run_cycles(delay);
        unique case (kind)
          0: cfg_if.enable = 1'b0;
          1: cfg_if.dom_enable = '0;
          default: cfg_if.array_en[9] = 1'b0;
        endcase
        run_cycles(60);
        if (starts_array[9] != 0) begin
          started_before++;
          if (aborts_seen[9] != 1) fail($sformatf("kind %0d delay %0d: no ABORT", kind, delay));
        end else begin
          blocked++;
        end
        drain(2000);
      end
    end
    $display("  %0d decisions issued before the enable fell (each aborted), %0d stopped",
             started_before, blocked);
    if (started_before == 0 || blocked == 0) fail("disable did not meet both sides of a decision");
    end_test("dr7_disable_in_decision");
  endtask

  // Count cycles in which a START waits in the issue stage
  always @(posedge clk) begin
    if (rst_n && u_dut.issue_allowed && u_dut.issue_hold) held_cycles++;
  end

  // Cycle of the first command of one kind to one array, or 0 when none was sent
  function automatic int unsigned first_sent(obm_cmd_op_e op, int unsigned array,
                                             output int unsigned count);
    int unsigned at = 0;
    count = 0;
    foreach (sent[k]) begin
      if (sent[k].op != op || (op != CMD_CONFIG && sent[k].array != array)) continue;
      if (count == 0) at = sent[k].at;
      count++;
    end
    return at;
  endfunction

  // An ABORT or a CONFIG that becomes ready while a START waits in the issue stage goes
  // out first, and the START follows once, later
  task automatic test_issue_hold();
    int unsigned held_total[2];
    begin_test("issue_hold");
    for (int unsigned kind = 0; kind < 2; kind++) begin
      held_total[kind] = 0;
      for (int unsigned delay = 0; delay < 16; delay++) begin
        int unsigned requested;
        int unsigned start_at;
        int unsigned start_count;
        int unsigned other_at;
        int unsigned other_count;
        string       name = (kind == 0) ? "CONFIG" : "ABORT";

        reset_all();
        cfg_if.dom_period[0] = NEVER;
        cfg_if.dom_enable = 8'h01;
        cfg_if.array_en = 32'h3;
        cfg_if.enable = 1'b1;
        t_length[0] = 300;
        t_length[1] = 5000;
        run_cycles(SETTLE + 2);

        // Put array 1 in flight, so that it can be aborted
        if (kind == 1) begin
          cfg_if.due_set = 32'h2;
          wait_start(1, 1);
          run_cycles(20);
        end

        // Start a decision for array 0, then raise the other command delay cycles later
        sent.delete();
        logging = 1'b1;
        held_cycles = 0;
        cfg_if.due_set = 32'h1;
        run_cycles(delay);
        requested = cycle;
        if (kind == 0) cfg_if.config_send = 1'b1;
        else cfg_if.array_en[1] = 1'b0;
        run_cycles(100);
        logging = 1'b0;
        held_total[kind] += held_cycles;

        // Check the order of the commands
        start_at = first_sent(CMD_START, 0, start_count);
        other_at = first_sent((kind == 0) ? CMD_CONFIG : CMD_ABORT, 1, other_count);
        if (start_count != 1) fail($sformatf("%s delay %0d: %0d STARTs to array 0", name, delay,
                                             start_count));
        if (other_count != 1) fail($sformatf("%s delay %0d: %0d %s commands", name, delay,
                                             other_count, name));
        if (held_cycles != 0 && !(other_at < start_at)) begin
          fail($sformatf("%s delay %0d: START held at cycle %0d went out before the %s at %0d",
                         name, delay, start_at, name, other_at));
        end
        if (start_at > requested + 1 && start_at < other_at) begin
          fail($sformatf("%s delay %0d: START at cycle %0d passed the %s requested at %0d", name,
                         delay, start_at, name, requested));
        end
        if (delay % 4 == 3 || held_cycles != 0) begin
          $display("  %-6s delay %2d: START at %0d, %s at %0d, held %0d cycles", name, delay,
                   int'(start_at) - int'(requested), name, int'(other_at) - int'(requested),
                   held_cycles);
        end
        cfg_if.array_en = 32'h3;
        cfg_if.enable = 1'b0;
        drain(20000);
      end
      if (held_total[kind] == 0) fail($sformatf("no START waited behind a %s",
                                                (kind == 0) ? "CONFIG" : "ABORT"));
    end
    end_test("issue_hold");
  endtask

  // DR-6: a bist reset with cap-many runs in flight; their RESTORING take cap slots
  task automatic test_restore_after_reset();
    int unsigned restoring     [$];
    int unsigned aborts_before [N];
    int unsigned victim;
    int unsigned parked;
    int unsigned starts_before;
    int unsigned peak;
    begin_test("dr6_restore");
    reset_all();
    cfg_if.dom_enable = 8'h0F;
    cfg_if.enable = 1'b1;
    cfg_if.cap = 5'd4;
    run_cycles(20000);
    while (m_count < 4) step();
    for (int unsigned a = 0; a < N; a++) begin
      if (t_state[a] != T_IDLE) restoring.push_back(a);
    end
    victim = dom(restoring[0]);
    for (int unsigned a = 0; a < 4 * PER_DOMAIN && restoring.size() < 6; a++) begin
      if (t_state[a] == T_IDLE && dom(a) != victim) restoring.push_back(a);
    end
    parked = restoring[5];
    begin
      string names = "";
      foreach (restoring[k]) names = {names, $sformatf(" %0d", restoring[k])};
      $display("  bist reset with %0d runs in flight, %0d dirty arrays restore:%s", m_count,
               restoring.size(), names);
    end

    // Reset in mid-traffic, dirty tiles restore on their own after release
    rst_n = 1'b0;
    arrivals.delete();
    events.delete();
    foreach (restoring[k]) begin
      t_state[restoring[k]] = T_RESTORE;
      t_remain[restoring[k]] = 1500 + 200 * k;
      t_waiting[restoring[k]] = 1'b0;
      t_cancelled[restoring[k]] = 1'b0;
    end
    t_park[parked] = 1'b1;
    run_cycles(3);
    starts_before = starts_total;

    // First cycle after release: a RESTORING and software due requests arrive
    rst_n = 1'b1;
    evt_if.valid = 1'b1;
    evt_if.evt = make_event(EVT_RESTORING, restoring[0], CAUSE_NONE);
    cfg_if.due_set = '1;
    for (int unsigned k = 1; k < restoring.size(); k++) begin
      events.push_back(make_event(EVT_RESTORING, restoring[k], CAUSE_NONE));
    end
    while (m_settle != 0) step();
    peak = cfg_if.inflight_count;
    $display("  after settle: %0d in flight with cap %0d, %0d STARTs", peak, cfg_if.cap,
             starts_total - starts_before);
    if (peak != restoring.size()) fail($sformatf("%0d restoring arrays counted", peak));
    run_cycles(200);
    if (starts_total != starts_before) fail("START while restoring arrays fill the cap");

    $display("  domain %0d disabled during the restore", victim);
    for (int unsigned a = 0; a < N; a++) aborts_before[a] = aborts_seen[a];
    cfg_if.dom_enable[victim] = 1'b0;
    run_cycles(40);
    foreach (restoring[k]) begin
      int unsigned a = restoring[k];
      int unsigned expected = (dom(a) == victim) ? 1 : 0;
      if (aborts_seen[a] - aborts_before[a] != expected) begin
        fail($sformatf(
             "restoring array %0d got %0d ABORTs, expected %0d",
             a,
             aborts_seen[a] - aborts_before[a],
             expected
             ));
      end
    end
    run_cycles(3000);
    $display("  after the restores: %0d STARTs, parked array %0d started %0d times",
             starts_total - starts_before, parked, starts_array[parked]);
    if (starts_total == starts_before) fail("no START after the restores");
    cfg_if.enable = 1'b0;
    drain(20000);
    end_test("dr6_restore");
  endtask

  // Weights change while every domain has arrays in flight
  task automatic test_weight_change();
    int unsigned first [ND] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int unsigned second[ND] = '{8, 7, 6, 5, 4, 3, 2, 1};
    begin_test("weight_change");
    reset_all();
    for (int unsigned d = 0; d < ND; d++) cfg_if.dom_weight[d] = OBM_WEIGHT_W'(first[d]);
    cfg_if.dom_enable = '1;
    cfg_if.enable = 1'b1;
    run_cycles(300000);
    $display("  weights reversed with %0d arrays in flight", m_count);
    for (int unsigned d = 0; d < ND; d++) cfg_if.dom_weight[d] = OBM_WEIGHT_W'(second[d]);
    run_cycles(100000);
    for (int unsigned d = 0; d < ND; d++) begin
      dom_cycles[d] = 0;
      starts_dom[d] = 0;
    end
    measuring = 1'b1;
    run_cycles(1000000);
    measuring = 1'b0;
    report_shares(second, '1, 1000000);
    cfg_if.enable = 1'b0;
    drain(20000);
    end_test("weight_change");
  endtask

  // An idle domain returning shares evenly with the domain that ran alone
  task automatic test_idle_return();
    int unsigned weights[ND] = '{16, 16, 1, 1, 1, 1, 1, 1};
    begin_test("idle_domain_return");
    reset_all();
    cfg_if.dom_weight[0] = 5'd16;
    cfg_if.dom_weight[1] = 5'd16;
    cfg_if.dom_period[0] = NEVER;
    cfg_if.dom_enable = 8'h03;
    cfg_if.enable = 1'b1;
    run_cycles(600000);
    $display("  domain 1 ran alone for 600000 cycles, %0d starts", starts_dom[1]);
    cfg_if.dom_period[0] = '0;
    cfg_if.due_set = 32'h0000_000F;
    measuring = 1'b1;
    for (int unsigned d = 0; d < ND; d++) starts_dom[d] = 0;
    for (int unsigned part = 1; part <= 4; part++) begin
      run_cycles(FAIR_WINDOW / 4);
      $display("  %0d cycles: domain 0 %0d starts, domain 1 %0d", part * FAIR_WINDOW / 4,
               starts_dom[0], starts_dom[1]);
    end
    measuring = 1'b0;
    report_shares(weights, 8'h03, FAIR_WINDOW);
    cfg_if.enable = 1'b0;
    drain(20000);
    end_test("idle_domain_return");
  endtask

  // DR-11: a 2.4M-cycle weight-1 run crosses the clamp, then never wins on a stale pass
  task automatic test_long_run();
    longint unsigned span;
    longint unsigned widest = 0;
    int unsigned     starts_after = 0;
    int unsigned     waited = 0;
    begin_test("dr11_long_run");
    reset_all();
    cfg_if.cap = 5'd2;
    cfg_if.age_limit = '0;
    cfg_if.dom_weight[1] = 5'd16;
    cfg_if.dom_period[0] = NEVER;
    cfg_if.array_en = 32'hFFFF_FFF1;
    t_override[0] = 2_400_000;
    for (int unsigned k = 4; k < 8; k++) t_length[k] = 1000;
    cfg_if.dom_enable = 8'h03;
    cfg_if.enable = 1'b1;
    cfg_if.due_set = 32'h1;
    wait_start(0, 1);
    cfg_if.dom_period[0] = '0;
    while (m_inflight[0]) begin
      step();
      span = u_dut.pass[0] - u_dut.pass_reference;
      if (u_dut.pass[0] >= u_dut.pass_reference && span > widest) widest = span;
      waited++;
      if (waited % 600000 == 0) begin
        $display("  %0d cycles: pass %0h reference %0h", waited, u_dut.pass[0],
                 u_dut.pass_reference);
      end
    end
    $display("  run ended after %0d cycles, widest lead %0h (clamp %0h)", waited, widest,
             64'(1) << 40);
    if (widest < (64'(1) << 40) || widest > (64'(1) << 40) + (64'(1) << 21)) begin
      fail("pass lead did not stop at the clamp");
    end
    for (int unsigned d = 0; d < ND; d++) starts_dom[d] = 0;
    run_cycles(200000);
    $display("  next 200000 cycles: domain 0 %0d starts, domain 1 %0d", starts_dom[0],
             starts_dom[1]);
    if (starts_dom[0] != 0) fail("domain with the higher pass won a decision");
    if (starts_dom[1] == 0) fail("domain 1 stopped");

    $display("  aging at 255: domain 0 was passed over, so it is chosen next");
    starts_after = starts_dom[1];
    cfg_if.age_limit = 8'd255;
    wait_start(0, 2);
    $display("  domain 0 chosen after %0d domain-1 decisions", starts_dom[1] - starts_after);
    if (starts_dom[1] - starts_after > 1) fail("aged domain not chosen next");
    wait_idle(0);
    starts_after = starts_dom[1];
    wait_start(0, 3);
    $display("  after its run: chosen again after %0d domain-1 decisions (limit 255)",
             starts_dom[1] - starts_after);
    if (starts_dom[1] - starts_after < 255 || starts_dom[1] - starts_after > 256) begin
      fail("aging did not pick domain 0 after 255 decisions");
    end
    cfg_if.enable = 1'b0;
    drain(3_000_000);
    end_test("dr11_long_run");
  endtask

  // Passes forced near the offset point keep their order and the shares hold
  task automatic test_offset();
    int unsigned                weights        [ND] = '{1, 2, 3, 4, 5, 6, 7, 8};
    logic        [ND-1:0][47:0] forced;
    logic        [  47:0]       base;
    bit                         crossed = 1'b0;
    begin_test("pass_offset");
    reset_all();
    for (int unsigned d = 0; d < ND; d++) cfg_if.dom_weight[d] = OBM_WEIGHT_W'(weights[d]);
    cfg_if.dom_enable = '1;
    cfg_if.enable = 1'b1;
    run_cycles(40000);
    base = u_dut.pass_reference;
    for (int unsigned d = 0; d < ND; d++) begin
      forced[d] = u_dut.pass[d] - base + (48'(1) << 47) - (48'(1) << 32);
    end
    $display("  passes moved to %0h above the reference", (48'(1) << 47) - (48'(1) << 32));
    // Overwrite the pass registers from the testbench for a few cycles so the
    // minimum pipeline refills with the moved values. A force would slow every
    // later read of these registers in Verilator, so plain writes are used.
    for (int unsigned k = 0; k < 6; k++) begin
      u_dut.u_select.pass_q = forced;
      u_dut.u_select.reference_q = (48'(1) << 47) - (48'(1) << 32);
      step();
    end
    measuring = 1'b1;
    for (int unsigned d = 0; d < ND; d++) starts_dom[d] = 0;
    for (int unsigned k = 0; k < 400000; k++) begin
      logic [ND-1:0][47:0] earlier;
      bit                  firing;
      firing  = u_dut.pass_reference[47];
      earlier = u_dut.pass;
      step();
      if (firing) begin
        crossed = 1'b1;
        for (int unsigned d = 0; d < ND; d++) begin
          logic [47:0] expected;
          expected = (earlier[d] < (48'(1) << 46)) ? '0 : earlier[d] - (48'(1) << 46);
          if (u_dut.pass[d] != expected) begin
            fail($sformatf(
                 "domain %0d pass %0h after the offset, expected %0h", d, u_dut.pass[d], expected));
          end
        end
        $display("  offset at cycle %0d: every pass moved down by 2^46", cycle);
      end
    end
    measuring = 1'b0;
    $display("  offset crossed %0b, reference now %0h", crossed, u_dut.pass_reference);
    if (!crossed) fail("reference never reached the offset point");
    if (u_dut.pass_reference >= (48'(1) << 47)) fail("offset not subtracted");
    report_shares(weights, '1, 400000);
    cfg_if.enable = 1'b0;
    drain(20000);
    end_test("pass_offset");
  endtask

  initial begin
    int unsigned mix_1to8[ND] = '{1, 2, 3, 4, 5, 6, 7, 8};
    int unsigned mix_a[ND] = '{16, 1, 1, 1, 1, 1, 1, 1};
    int unsigned mix_b[ND] = '{16, 16, 16, 16, 16, 16, 16, 1};

    cycle = 0;
    test_failures = 0;
    prev.rst_n = 1'b0;
    $display("obm_sched_tb: %0d arrays, %0d per domain, settle %0d cycles", N, PER_DOMAIN, SETTLE);

    test_due_rule();
    test_disable_in_decision();
    test_issue_hold();
    test_restore_after_reset();
    test_short_period();
    test_offset();
    fairness("fair_weights_1_to_8", mix_1to8, ND);
    fairness("dr9_mix_16_and_7x1", mix_a, ND);
    fairness("dr9_mix_7x16_and_1", mix_b, 7);
    test_weight_change();
    test_idle_return();
    test_long_run();

    $display("");
    $display("summary after %0d cycles:", cycle);
    foreach (summary[i]) $display("  %s", summary[i]);
    if (test_failures == 0) $display("TEST PASSED: obm_scheduler, %0d tests", summary.size());
    else
      $display(
          "TEST FAILED: obm_scheduler, %0d of %0d tests failed", test_failures, summary.size()
      );
    $finish;
  end

endmodule
