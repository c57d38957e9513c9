// Domains without arrays

  localparam int unsigned DOMAINS = 8;
  localparam int unsigned TOP_RADIX = 4;

  // Cycles without a test operation that separate two in-flight periods of one array. A run on
  // an idle port leaves at most one cycle free between operations, and a restart needs the
  // terminal event, a decision and the START, which take far longer.
  localparam int RESTART_GAP = 6;

  // Cycles from a START to the first operation, or from the last operation to the terminal
  // event at the controller, with margin
  localparam int FLIGHT_GUARD = 40;
  localparam int HISTORY = 4096;

  function automatic bit [7:0] populated_domains();
    bit [7:0] used = '0;
    for (int k = 0; k < int'(N); k++) used[DOMAIN_T[k]] = 1'b1;
    return used;
  endfunction

  function automatic logic [31:0] arrays_of(int d);
    logic [31:0] mask = '0;
    for (int k = 0; k < int'(N); k++) if (int'(DOMAIN_T[k]) == d) mask[k] = 1'b1;
    return mask;
  endfunction

  function automatic int unsigned tree_levels();
    int unsigned levels = 1;
    longint unsigned span = TOP_RADIX;
    while (span < N) begin
      span *= TOP_RADIX;
      levels++;
    end
    return levels;
  endfunction

  // Give the k-th weight of a list to the domain of array k, the lowest array deciding, so a mix
  // follows the arrays whichever domains they sit in
  function automatic void weights_by_array(int listed[8], output int placed[8]);
    for (int d = 0; d < 8; d++) placed[d] = 1;
    for (int k = (N < 8 ? N : 8) - 1; k >= 0; k--) placed[DOMAIN_T[k]] = listed[k];
  endfunction

  function automatic int clamp_weight(int weight);
    return weight == 0 ? 1 : (weight > 16 ? 16 : weight);
  endfunction

  function automatic logic [31:0] dctrl_word(bit enable, bit extended, int weight, int starve);
    return {8'd0, 8'(starve), 3'd0, 5'(weight), 6'd0, extended, enable};
  endfunction

  // Test operations at each RAM, one flag per cycle
  bit op_seen[N][HISTORY];
  longint ops_before[N];
  int last_op[N];
  int shortest_restart;
  int period_start[N];
  bit start_log_on;
  int start_origin;
  int start_array[$];
  int start_at[$];

  // Interrupt cycles of the domains without arrays
  int empty_irq_cycles;
  int empty_irq_first;

  initial begin
    foreach (last_op[k]) last_op[k] = -1_000_000;
    foreach (period_start[k]) period_start[k] = -1_000_000;
    shortest_restart = 1_000_000;
    start_log_on = 1'b0;
    empty_irq_cycles = 0;
    empty_irq_first = -1;
  end

  always @(negedge clk) begin
    for (int k = 0; k < int'(N); k++) begin
      longint ops;
      bit seen;
      if (!tb_started || !rams.exists(k)) continue;
      ops = rams[k].reads + rams[k].writes - mission_reads[k] - mission_writes[k];
      seen = ops != ops_before[k];
      ops_before[k] = ops;
      op_seen[k][int'(cycle)%HISTORY] = seen;
      if (!seen) continue;

      // Log the first operation after a gap as the start of an in-flight period
      if (int'(cycle) - last_op[k] > RESTART_GAP) begin
        if (last_op[k] >= 0 && int'(cycle) - last_op[k] < shortest_restart)
          shortest_restart = int'(cycle) - last_op[k];
        period_start[k] = int'(cycle);
        if (start_log_on) begin
          start_array.push_back(k);
          start_at.push_back(int'(cycle) - start_origin);
        end
      end
      last_op[k] = int'(cycle);
    end
  end

  always @(posedge clk) begin
    if (tb_started && bist_rst_n && (irq & ~populated_domains()) != 0) begin
      if (empty_irq_first < 0) empty_irq_first = int'(cycle);
      empty_irq_cycles++;
    end
  end

  function automatic void check_empty_irq(string where);
    check(empty_irq_cycles == 0, $sformatf(
          "%s: interrupt of a domain without arrays high in %0d cycles, first at cycle %0d", where,
          empty_irq_cycles, empty_irq_first));
  endfunction

  // True when no array started or ended an in-flight period between two cycles, judged from
  // the test operations around them, with the arrays in flight throughout in in_flight. Call it
  // once the later cycle is FLIGHT_GUARD cycles past.
  function automatic bit flight_steady(int from, int to, output logic [31:0] in_flight);
    in_flight = '0;
    for (int k = 0; k < int'(N); k++) begin
      int gap = 0;
      int worst = 0;
      bit any = 1'b0;
      for (int c = from - FLIGHT_GUARD; c <= to + FLIGHT_GUARD; c++) begin
        if (op_seen[k][c%HISTORY]) begin
          any = 1'b1;
          gap = 0;
        end else begin
          gap++;
          if (gap > worst) worst = gap;
        end
      end
      if (any && worst > RESTART_GAP) return 1'b0;
      in_flight[k] = any;
    end
    return 1'b1;
  endfunction

  // Arrays surely in flight at a cycle (operations without a restart gap on both sides of it)
  // and arrays possibly in flight (an operation within FLIGHT_GUARD cycles)
  localparam int SAMPLE_SLACK = 3;

  function automatic void flight_bounds(int at, output logic [31:0] surely,
                                        output logic [31:0] maybe);
    surely = '0;
    maybe  = '0;
    for (int k = 0; k < int'(N); k++) begin
      int gap = 0;
      int worst = 0;
      for (int c = at - SAMPLE_SLACK - RESTART_GAP; c <= at + SAMPLE_SLACK + RESTART_GAP; c++) begin
        gap = op_seen[k][c%HISTORY] ? 0 : gap + 1;
        if (gap > worst) worst = gap;
      end
      surely[k] = worst <= RESTART_GAP;
      for (int c = at - FLIGHT_GUARD; c <= at + FLIGHT_GUARD && !maybe[k]; c++)
        if (op_seen[k][c%HISTORY]) maybe[k] = 1'b1;
    end
  endfunction

  // Register samples waiting until the operations after them are known. The source is
  // -1 for STATUS, -2 for ARRAY_INFLIGHT and the domain for DSTATUS.
  typedef struct {
    int at;
    int source;
    logic [31:0] value;
  } flight_sample_t;
  flight_sample_t flight_samples[$];
  int bound_checks;
  int changing_samples;
  int changing_status[3];

  task automatic sample_flight(int source, output logic [31:0] value);
    flight_sample_t s;
    if (source == -1) reg_read(REG_STATUS, value);
    else if (source == -2) reg_read(REG_ARRAY_INFLIGHT, value);
    else reg_read(dreg(source, REG_DSTATUS), value);
    s.at = int'(cycle) - 1;
    s.source = source;
    s.value = value;
    flight_samples.push_back(s);
  endtask

  // Check every sample old enough against the bounds from the RAM ports
  function automatic void check_flight_samples(string where);
    while (flight_samples.size() > 0 && flight_samples[0].at + FLIGHT_GUARD + 2 < int'(cycle)) begin
      flight_sample_t s = flight_samples.pop_front();
      logic [31:0] surely;
      logic [31:0] maybe;
      int low;
      int high;
      int seen;
      string name;
      flight_bounds(s.at, surely, maybe);
      if (s.source == -2) begin
        name = "ARRAY_INFLIGHT";
        check((s.value & surely) == surely && (s.value & ~maybe) == 0, $sformatf(
              "%s: ARRAY_INFLIGHT %08h at cycle %0d, %08h surely and %08h possibly in flight",
              where, s.value, s.at, surely, maybe));
        low = $countones(surely);
        high = $countones(maybe);
        seen = $countones(s.value);
      end else begin
        logic [31:0] scope = s.source == -1 ? '1 : arrays_of(s.source);
        name = s.source == -1 ? "STATUS" : $sformatf("domain %0d DSTATUS", s.source);
        low = $countones(surely & scope);
        high = $countones(maybe & scope);
        seen = int'(s.value[7:0]);
        check(seen >= low && seen <= high && s.value[31:8] == 0, $sformatf(
              "%s: %s %08h at cycle %0d, %0d to %0d arrays in flight at the RAM ports (%08h, %08h)",
              where, name, s.value, s.at, low, high, surely, maybe));
      end
      bound_checks++;
      if (surely != maybe) begin
        changing_samples++;
        if (s.source == -1 && seen - low >= 0 && seen - low <= 2) changing_status[seen-low]++;
      end
    end
  endfunction

  // Registers of one domain page against their specified values
  task automatic expect_domain(int d, logic [31:0] dctrl, logic [31:0] period, bit [1:0] irq_enable,
                               string where);
    logic [31:0] v;
    reg_read(dreg(d, REG_DCTRL), v);
    check(v == dctrl, $sformatf("%s: domain %0d DCTRL %08h, expected %08h", where, d, v, dctrl));
    reg_read(dreg(d, REG_PERIOD), v);
    check(v == period, $sformatf("%s: domain %0d PERIOD %08h, expected %08h", where, d, v, period));
    reg_read(dreg(d, REG_IRQ_ENABLE), v);
    check(v == 32'(irq_enable), $sformatf("%s: domain %0d IRQ_ENABLE %08h, expected %0h", where, d,
                                          v, irq_enable));
  endtask

  // Counters, status and in-flight count of a domain without arrays read 0
  task automatic expect_empty_idle(int d, string where);
    logic [31:0] v;
    logic [11:0] offsets[5] = '{REG_RUN_COUNT, REG_ABORT_COUNT, REG_FAIL_COUNT, REG_IRQ_STATUS,
                                REG_DSTATUS};
    string names[5] = '{"RUN_COUNT", "ABORT_COUNT", "FAIL_COUNT", "IRQ_STATUS", "DSTATUS"};
    foreach (offsets[i]) begin
      reg_read(dreg(d, offsets[i]), v);
      check(v == 0, $sformatf("%s: domain %0d without arrays reads %s %08h", where, d, names[i], v));
    end
  endtask

  // Write one DCTRL value with every reserved bit set and read it back
  task automatic write_dctrl(int d, bit enable, bit extended, int weight, int starve,
                             string where);
    logic [31:0] v;
    logic [31:0] expected = dctrl_word(enable, extended, clamp_weight(weight), starve);
    reg_write(dreg(d, REG_DCTRL), dctrl_word(enable, extended, weight, starve) | 32'hff00_e0fc);
    reg_read(dreg(d, REG_DCTRL), v);
    check(v == expected, $sformatf("%s: domain %0d DCTRL written with weight %0d reads %08h, expected %08h",
                                   where, d, weight, v, expected));
  endtask

  task automatic write_period(int d, logic [31:0] period, string where);
    logic [31:0] v;
    reg_write(dreg(d, REG_PERIOD), period);
    reg_read(dreg(d, REG_PERIOD), v);
    check(v == period, $sformatf("%s: domain %0d PERIOD written %08h reads %08h", where, d, period,
                                 v));
  endtask

  // Register access to every domain page, with and without arrays
  task automatic test_empty_regs();
    bit [7:0] used = populated_domains();
    int weights[8] = '{0, 1, 2, 7, 15, 16, 17, 31};
    logic [31:0] periods[3] = '{32'hffff_ffff, 32'h0, 32'h1234_5678};
    logic [31:0] shallow = '0;
    logic [31:0] v;
    test_name = "empty_regs";
    $display("[empty_regs] domains with arrays %b", used);
    reset_all();

    // Read the reset values
    $display("[empty_regs] reset values of every domain page");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      expect_domain(d, dctrl_word(1'b0, 1'b0, 1, 8), 32'h0, 2'b00, "reset");
      expect_empty_idle(d, "reset");
    end

    // Write fields with clamps and reserved bits
    $display("[empty_regs] DCTRL, PERIOD and IRQ_ENABLE written and read back");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      foreach (weights[i])
        write_dctrl(d, 1'(i), 1'(i >> 1), weights[i], (17 * i + d) % 256, "write");
      foreach (periods[i]) write_period(d, periods[i] ^ 32'(d), "write");
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'hffff_ffff);
      reg_read(dreg(d, REG_IRQ_ENABLE), v);
      check(v == 32'h3, $sformatf("domain %0d IRQ_ENABLE reads %08h after all ones", d, v));
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'h0);
    end

    // Write read-only, counter and clear fields, which stay 0
    $display("[empty_regs] counter clears, status clears and in-flight count writes");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      if (used[d]) continue;
      reg_write(dreg(d, REG_RUN_COUNT), 32'hffff_ffff);
      reg_write(dreg(d, REG_ABORT_COUNT), 32'hffff_ffff);
      reg_write(dreg(d, REG_FAIL_COUNT), 32'hffff_ffff);
      reg_write(dreg(d, REG_IRQ_STATUS), 32'hffff_ffff);
      reg_write(dreg(d, REG_DSTATUS), 32'hffff_ffff);
      expect_empty_idle(d, "after writes");
    end

    // Give each page its own values, so an aliased page shows
    $display("[empty_regs] distinct values in every page");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      reg_write(dreg(d, REG_PERIOD), 32'h1000_0000 * (d + 1) + 32'(d));
      reg_write(dreg(d, REG_DCTRL), dctrl_word(1'b0, d[0], d + 9, 16 + d));
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'(d % 4));
    end
    for (int d = 0; d < int'(DOMAINS); d++)
      expect_domain(d, dctrl_word(1'b0, d[0], d + 9 > 16 ? 16 : d + 9, 16 + d),
                    32'h1000_0000 * (d + 1) + 32'(d), 2'(d % 4), "distinct values");

    // Enable the empty domains alone, nothing may become due or start
    $display("[empty_regs] domains without arrays enabled with PERIOD 0, the others disabled");
    reg_write(REG_CTRL, {19'd0, 5'd16, 7'd0, 1'b1});
    for (int d = 0; d < int'(DOMAINS); d++) begin
      if (used[d]) continue;
      write_period(d, 32'h0, "enabled");
      write_dctrl(d, 1'b1, 1'b1, 16, 1, "enabled");
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
    end
    for (int i = 0; i < 200; i++) begin
      logic [31:0] due;
      logic [31:0] inflight;
      logic [31:0] status;
      reg_read(REG_ARRAY_DUE, due);
      reg_read(REG_ARRAY_INFLIGHT, inflight);
      reg_read(REG_STATUS, status);
      if (due != 0 || inflight != 0 || status[7:0] != 0) begin
        fail($sformatf("empty domains enabled: due %08h, in flight %08h, STATUS %08h", due,
                       inflight, status));
        break;
      end
    end
    for (int d = 0; d < int'(DOMAINS); d++) begin
      counts_t c;
      read_counts(d, c);
      check(c.runs == 0 && c.aborts == 0 && c.fails == 0, $sformatf(
            "empty domains enabled: domain %0d counted %0d runs, %0d aborts, %0d fails", d, c.runs,
            c.aborts, c.fails));
      if (!used[d]) expect_empty_idle(d, "empty domains enabled");
    end

    // Arrays started through ARRAY_DUE run once each beside the enabled empty domains. Arrays
    // deeper than 1,024 words are left out to keep the run short.
    $display("[empty_regs] one run on every shallow array beside the enabled empty domains");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      if (!used[d]) continue;
      reg_write(dreg(d, REG_PERIOD), 32'hffff_ffff);
      reg_write(dreg(d, REG_DCTRL), dctrl_word(1'b1, 1'b0, 1, 8));
    end
    for (int k = 0; k < int'(N); k++) if (DEPTH_T[k] <= 1024) shallow[k] = 1'b1;
    run_clean(shallow, 8'h00, 1'b0, "empty domains enabled", 200_000);
    for (int d = 0; d < int'(DOMAINS); d++) if (!used[d]) expect_empty_idle(d, "after the runs");
    check_empty_irq("empty_regs");
  endtask

  // Events of every kind in the domains with arrays leave the empty domains untouched
  task automatic test_empty_irq();
    bit [7:0] used = populated_domains();
    logic [31:0] v;
    status_t s;
    fault_t f;
    test_name = "empty_irq";
    reset_all();
    empty_irq_cycles = 0;
    empty_irq_first = -1;
    for (int d = 0; d < int'(DOMAINS); d++) begin
      reg_write(dreg(d, REG_PERIOD), used[d] ? 32'hffff_ffff : 32'h0);
      reg_write(dreg(d, REG_DCTRL), used[d] ? dctrl_word(1'b1, 1'b0, 1, 1) :
                                              dctrl_word(1'b1, 1'b1, 16, 1));
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
    end
    reg_write(REG_CTRL, {19'd0, 5'd16, 7'd0, 1'b1});

    // Fail a run on array 0
    $display("[empty_irq] failing run on array 0 (domain %0d)", DOMAIN_T[0]);
    f = '{kind: F_SAF, vword: 17, vbit: 3, aword: -1, abit: 0, avalue: 0, vvalue: 0, sense: 0,
          on_read: 0};
    f.vvalue = rams[0].mem[17][3];
    rams[0].inject(f);
    faulty[0] = 1'b1;
    make_due(array_bit(0));
    wait_quiet(array_bit(0), 100_000, "failing run");
    read_status(0, s);
    reg_read(dreg(DOMAIN_T[0], REG_IRQ_STATUS), v);
    check(s.outcome == OUTCOME_FAIL && v[IRQ_FAIL] && irq[DOMAIN_T[0]], $sformatf(
          "failing run: outcome %0d, domain %0d IRQ_STATUS %08h, irq %b", s.outcome, DOMAIN_T[0],
          v, irq));
    reg_read(REG_LOG_ENTRY0, v);
    check(v[31] && v[6:0] == 0 && v[10:8] == 3'(DOMAIN_T[0]), $sformatf(
          "failing run: log head %08h, array 0 of domain %0d expected", v, DOMAIN_T[0]));

    // Abort array 1 by a mission write in M1 scan2, starved at once with STARVE_LIMIT 1
    $display("[empty_irq] mission write abort and starvation on array 1 (domain %0d)", DOMAIN_T[1]);
    arm(1, TRIG_WRITE, step_start(1, 1) + 10);
    make_due(array_bit(1));
    wait_hit(1, 100_000);
    wait_quiet(array_bit(1), 100_000, "mission write abort");
    read_status(1, s);
    reg_read(dreg(DOMAIN_T[1], REG_IRQ_STATUS), v);
    check(s.outcome == OUTCOME_PASS && s.cause == CAUSE_MISSION_WRITE && v[IRQ_STARVED] &&
          irq[DOMAIN_T[1]], $sformatf(
          "mission write abort: outcome %0d cause %0d, domain %0d IRQ_STATUS %08h, irq %b",
          s.outcome, s.cause, DOMAIN_T[1], v, irq));

    // Abort array 3 by its array enable
    $display("[empty_irq] soft abort of array 3 (domain %0d)", DOMAIN_T[3]);
    arm(3, TRIG_FLAG, step_start(3, 3) + 5);
    make_due(array_bit(3));
    wait_hit(3, 100_000);
    reg_write(REG_ARRAY_EN, ~array_bit(3) & ('1 >> (32 - N)));
    wait_idle(array_bit(3), 100_000, "soft abort");
    read_status(3, s);
    check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_SOFT, $sformatf(
          "soft abort: outcome %0d cause %0d", s.outcome, s.cause));
    reg_write(REG_ARRAY_EN, '1);

    // Run every array again
    $display("[empty_irq] runs on every array");
    rams[0].clear_faults();
    faulty[0] = 1'b0;
    adopt_contents(0);
    make_due('1 >> (32 - N));
    wait_quiet('1 >> (32 - N), 200_000, "runs on every array");
    for (int d = 0; d < int'(DOMAINS); d++) begin
      if (used[d]) continue;
      expect_empty_idle(d, "after events");
      reg_read(dreg(d, REG_DCTRL), v);
      check(v == dctrl_word(1'b1, 1'b1, 16, 1), $sformatf(
            "after events: domain %0d DCTRL %08h", d, v));
    end
    check_empty_irq("empty_irq");
    $display("[empty_irq] interrupts of the domains without arrays stayed low, irq now %b", irq);
    reset_all();
  endtask

  // Share of in-flight cycles of each domain over one window
  longint busy[DOMAINS];
  int most_in_flight;
  int most_domain[DOMAINS];
  int over_cap;

  // Write fields of the empty domains while the window runs and read each one back
  task automatic stir_empty(int end_cycle);
    bit [7:0] used = populated_domains();
    int weights[6] = '{16, 1, 0, 17, 8, 31};
    logic [31:0] periods[3] = '{32'h0, 32'h5, 32'hffff_ffff};
    int i = 0;
    while (int'(cycle) < end_cycle) begin
      for (int d = 0; d < int'(DOMAINS); d++) begin
        if (used[d]) continue;
        write_dctrl(d, 1'(i), 1'(i >> 1), weights[i%6], i % 3, "stir");
        write_period(d, periods[i%3], "stir");
        reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
        reg_write(dreg(d, REG_RUN_COUNT), 32'h1);
        reg_write(dreg(d, REG_IRQ_STATUS), 32'h3);
      end
      i++;
      wait_cycles(200);
    end
  endtask

  // Saturated demand for one window, shares against the scheduler model
  // empty_mode 0 leaves the domains without arrays at reset, 1 enables them at weight 16 with
  // PERIOD 0 beforehand, and 2 writes them throughout the window.
  task automatic saturated_window(string what, int cap, int weights[8], logic [31:0] arrays,
                                  int window, int empty_mode, output int arrays_started[$],
                                  output int started_at[$]);
    bit [7:0] used = populated_domains();
    obm_sched_model model = new(N, DEPTH_T, DOMAIN_T);
    longint total = 0;
    int last;
    int reachable = 0;
    logic [31:0] v;
    test_name = what;
    reset_all();
    empty_irq_cycles = 0;
    empty_irq_first = -1;

    // Configure with the global enable off
    reg_write(REG_CTRL, {19'd0, 5'(cap), 7'd0, 1'b0});
    reg_write(REG_ARRAY_EN, arrays);
    for (int d = 0; d < int'(DOMAINS); d++) begin
      if (used[d]) begin
        reg_write(dreg(d, REG_PERIOD), 32'h0);
        reg_write(dreg(d, REG_DCTRL), dctrl_word(1'b1, 1'b0, weights[d], 8));
      end else if (empty_mode == 1) begin
        write_period(d, 32'h0, what);
        write_dctrl(d, 1'b1, 1'b1, 16, 1, what);
        reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
      end
    end
    for (int k = 0; k < int'(N); k++) if (arrays[k]) reachable++;
    if (reachable > cap) reachable = cap;

    // Enable and sample the in-flight bits until the window ends
    foreach (busy[d]) begin
      busy[d] = 0;
      most_domain[d] = 0;
    end
    most_in_flight = 0;
    over_cap = 0;
    start_array.delete();
    start_at.delete();
    start_origin = int'(cycle);
    start_log_on = 1'b1;
    reg_write(REG_CTRL, {19'd0, 5'(cap), 7'd0, 1'b1});
    last = int'(cycle);
    fork
      if (empty_mode == 2) stir_empty(start_origin + window);
      while (int'(cycle) - start_origin < window) begin
        int count[DOMAINS];
        reg_read(REG_ARRAY_INFLIGHT, v);
        foreach (count[d]) count[d] = 0;
        for (int k = 0; k < int'(N); k++) if (v[k]) count[DOMAIN_T[k]]++;
        foreach (count[d]) begin
          busy[d] += longint'(count[d]) * longint'(int'(cycle) - last);
          if (count[d] > most_domain[d]) most_domain[d] = count[d];
        end
        last = int'(cycle);
        reg_read(REG_STATUS, v);
        if (int'(v[7:0]) > most_in_flight) most_in_flight = int'(v[7:0]);
        if (int'(v[7:0]) > cap) over_cap++;
      end
    join
    start_log_on = 1'b0;
    arrays_started = start_array;
    started_at = start_at;

    // Stop and let every array come back to rest
    reg_write(REG_CTRL, {19'd0, 5'(cap), 7'd0, 1'b0});
    wait_idle('1 >> (32 - N), 200_000, what);
    for (int d = 0; d < int'(DOMAINS); d++) if (!used[d]) expect_empty_idle(d, what);
    check_empty_irq(what);

    // Predict over the domains with arrays
    for (int d = 0; d < int'(DOMAINS); d++) begin
      model.weight[d] = used[d] ? clamp_weight(weights[d]) : 1;
      model.domain_enable[d] = used[d];
    end
    for (int k = 0; k < int'(N); k++) model.array_enable[k] = arrays[k];
    model.cap = cap;
    model.set_levels(tree_levels());
    model.run_saturated(window);

    // Compare with the model
    foreach (busy[d]) total += busy[d];
    $display("[%s] cap %0d: at most %0d in flight, %0d samples over the cap, %0d starts", what, cap,
             most_in_flight, over_cap, arrays_started.size());
    check(most_in_flight == reachable && over_cap == 0, $sformatf(
          "%s: at most %0d in flight at cap %0d, %0d expected, %0d samples over the cap", what,
          most_in_flight, cap, reachable, over_cap));
    for (int d = 0; d < int'(DOMAINS); d++) begin
      real measured = total == 0 ? 0.0 : 100.0 * real'(busy[d]) / real'(total);
      real predicted = model.share(d);
      if (!used[d]) continue;
      $display("FIGURE %s_share_d%0d %.2f target %.2f+-5 (weight %0d, at most %0d in flight)",
               what, d, measured, predicted, clamp_weight(weights[d]), most_domain[d]);
      check(measured - predicted <= 5.0 && predicted - measured <= 5.0, $sformatf(
            "%s: domain %0d share %.2f%%, model %.2f%%", what, d, measured, predicted));
    end
  endtask

  function automatic void compare_starts(string what, int base_arrays[$], int base_at[$],
                                         int arrays_started[$], int started_at[$], int window);
    int base_count = 0;
    int count = 0;
    int first_diff = -1;
    int late = 0;
    foreach (base_at[i]) if (base_at[i] < window) base_count++;
    foreach (started_at[i]) if (started_at[i] < window) count++;
    for (int i = 0; i < base_count && i < count; i++) begin
      if (base_arrays[i] != arrays_started[i]) begin
        first_diff = i;
        break;
      end
      if (base_at[i] != started_at[i]) late++;
    end
    $display("[%s] %0d starts in the window against %0d at reset values, %0d at another cycle",
             what, count, base_count, late);
    if (first_diff >= 0)
      fail($sformatf(
           "%s: start %0d went to array %0d at cycle %0d, at reset values to array %0d at cycle %0d",
           what, first_diff, arrays_started[first_diff], started_at[first_diff],
           base_arrays[first_diff], base_at[first_diff]));
    check(count == base_count && late == 0, $sformatf(
          "%s: %0d starts, %0d of them at another cycle, against %0d starts at reset values", what,
          count, late, base_count));
  endfunction

  // Writes to the empty domains change neither the starts nor the shares
  localparam int SCHED_WINDOW = 50_000;

  task automatic test_empty_sched();
    int listed[8] = '{2, 5, 1, 1, 9, 16, 1, 1};
    int weights[8];
    logic [31:0] arrays = ('1 >> (32 - N)) & ~32'h4;
    int base_arrays[$];
    int base_at[$];
    int arrays_started[$];
    int started_at[$];
    weights_by_array(listed, weights);
    $display("[empty_sched] empty domains at reset values");
    saturated_window("empty_sched_reset", 2, weights, arrays, SCHED_WINDOW, 0, base_arrays,
                     base_at);
    $display("[empty_sched] empty domains enabled at weight 16 and PERIOD 0");
    saturated_window("empty_sched_enabled", 2, weights, arrays, SCHED_WINDOW, 1, arrays_started,
                     started_at);
    compare_starts("empty_sched_enabled", base_arrays, base_at, arrays_started, started_at,
                   SCHED_WINDOW);
    $display("[empty_sched] empty domains written throughout the window");
    saturated_window("empty_sched_written", 2, weights, arrays, SCHED_WINDOW, 2, arrays_started,
                     started_at);
    compare_starts("empty_sched_written", base_arrays, base_at, arrays_started, started_at,
                   SCHED_WINDOW);
    $display("[empty_sched] shortest gap between two in-flight periods of one array: %0d cycles",
             shortest_restart);
  endtask

  // Weights 1 to 16 beside empty domains at weight 16
  task automatic test_empty_weights();
    int first_listed[8] = '{1, 16, 1, 4, 8, 16, 1, 1};
    int second_listed[8] = '{7, 12, 1, 16, 1, 5, 1, 1};
    int first[8];
    int second[8];
    int pair[8] = '{default: 1};
    logic [31:0] arrays = ('1 >> (32 - N)) & ~32'h4;
    logic [31:0] equal_runs = '0;
    int arrays_started[$];
    int started_at[$];
    weights_by_array(first_listed, first);
    weights_by_array(second_listed, second);

    // Share one slot between two domains whose arrays have the same depth
    equal_runs[0] = 1'b1;
    pair[DOMAIN_T[0]] = 16;
    for (int k = 1; k < int'(N) && $countones(equal_runs) < 2; k++)
      if (DEPTH_T[k] == DEPTH_T[0] && DOMAIN_T[k] != DOMAIN_T[0]) equal_runs[k] = 1'b1;
    $display("[empty_weights] weights 16 and 1 on arrays %08h of equal depth, cap 1", equal_runs);
    saturated_window("empty_weights_cap1", 1, pair, equal_runs, 30_000, 1, arrays_started,
                     started_at);
    $display("[empty_weights] weights 1, 16, 4, 8 and 16, cap 2");
    saturated_window("empty_weights_cap2", 2, first, arrays, SCHED_WINDOW, 1, arrays_started,
                     started_at);
    $display("[empty_weights] weights 7, 12, 16, 1 and 5, cap 3");
    saturated_window("empty_weights_cap3", 3, second, arrays, SCHED_WINDOW, 1, arrays_started,
                     started_at);
  endtask

  // In-flight registers against the arrays seen in flight at the RAM ports
  int steady_samples;
  int unsteady_samples;
  int steady_totals[17];

  function automatic void clear_flight_counts();
    steady_samples = 0;
    unsteady_samples = 0;
    foreach (steady_totals[t]) steady_totals[t] = 0;
  endfunction

  // Read STATUS, every DSTATUS and ARRAY_INFLIGHT, and compare them exactly when no array
  // started or ended around the reads
  task automatic inflight_group(int cap, string where);
    logic [31:0] inflight_before;
    logic [31:0] inflight_after;
    logic [31:0] status_before;
    logic [31:0] status_after;
    logic [31:0] dstatus[DOMAINS];
    logic [31:0] expected;
    int from;
    int to;
    int sum = 0;
    bit agree = 1'b1;
    from = int'(cycle);
    sample_flight(-2, inflight_before);
    sample_flight(-1, status_before);
    foreach (dstatus[d]) sample_flight(d, dstatus[d]);
    sample_flight(-1, status_after);
    sample_flight(-2, inflight_after);
    to = int'(cycle);

    // Check the bounds that hold in every sample
    foreach (dstatus[d]) begin
      sum += int'(dstatus[d]);
      if (dstatus[d] > $countones(arrays_of(d)))
        fail($sformatf("%s: domain %0d DSTATUS %08h with %0d arrays", where, d, dstatus[d],
                       $countones(arrays_of(d))));
    end
    if (status_before[7:0] > cap || status_after[7:0] > cap)
      fail($sformatf("%s: STATUS %08h then %08h at cap %0d", where, status_before, status_after,
                     cap));

    // Compare exactly while no array started or ended
    wait_cycles(FLIGHT_GUARD + 2);
    check_flight_samples(where);
    if (!flight_steady(from, to, expected)) begin
      unsteady_samples++;
      return;
    end
    steady_samples++;
    steady_totals[sum > 16 ? 16 : sum]++;
    if (inflight_before != expected || inflight_after != expected ||
        int'(status_before[7:0]) != $countones(expected) ||
        int'(status_after[7:0]) != $countones(expected))
      agree = 1'b0;
    foreach (dstatus[d])
      if (int'(dstatus[d]) != $countones(expected & arrays_of(d))) agree = 1'b0;
    checks++;
    if (!agree) begin
      string counts = "";
      foreach (dstatus[d]) counts = {counts, $sformatf(" %0d", dstatus[d])};
      fail($sformatf(
           "%s: STATUS %08h and %08h, DSTATUS%s, ARRAY_INFLIGHT %08h and %08h, RAM ports %08h",
           where, status_before, status_after, counts, inflight_before, inflight_after, expected));
    end
  endtask

  function automatic void report_flight_counts(string where);
    $display("[inflight_sum] %s: %0d steady samples compared, %0d skipped across a start or end",
             where, steady_samples, unsteady_samples);
    for (int t = 0; t <= 16; t++)
      if (steady_totals[t] > 0) $display("  %0d in flight in %0d samples", t, steady_totals[t]);
  endfunction

  // Start single shallow arrays at random gaps, so the count stays below the cap and changes
  // often. The gaps average about 720, 360 and 180 cycles in the three thirds of the groups.
  localparam int SPARSE_CAP = 8;
  localparam int SPARSE_GROUPS = 240;

  task automatic sparse_demand();
    logic [31:0] shallow = '0;
    int pool[$];
    for (int k = 0; k < int'(N); k++) begin
      if (DEPTH_T[k] > 1024) continue;
      shallow[k] = 1'b1;
      pool.push_back(k);
    end
    $display("[inflight_sum] single starts on arrays %08h at cap %0d", shallow, SPARSE_CAP);
    clear_flight_counts();
    reg_write(REG_CTRL, {19'd0, 5'(SPARSE_CAP), 7'd0, 1'b1});
    for (int group = 0; group < SPARSE_GROUPS; group++) begin
      if ($urandom_range(7 >> (3 * group / SPARSE_GROUPS), 0) == 0)
        make_due(array_bit(pool[$urandom_range(pool.size() - 1, 0)]));
      inflight_group(SPARSE_CAP, "single starts");
    end
    report_flight_counts("single starts");
    check_flight_samples("single starts");
    check(steady_samples >= SPARSE_GROUPS / 4, $sformatf("single starts: only %0d steady samples",
                                                         steady_samples));
    for (int t = 0; t <= 3; t++)
      check(steady_totals[t] > 0, $sformatf("single starts: %0d in flight never sampled", t));
    wait_quiet('1 >> (32 - N), 100_000, "single starts");
  endtask

  // Hand a slot of cap 2 from one array to another. The START of the second array is placed
  // one cycle later in each round, from well before the terminal event of the first until the
  // terminal event holds the decision back by its blank cycles. A decision takes at least one
  // cycle before its START, so the last round before that jump issues its START in or after
  // the cycle of the terminal event, and one round of the unbroken run issues it in that cycle.
  localparam int HANDOVER_EARLY = 40;
  localparam int HANDOVER_LATE = 24;

  task automatic handover_sweep(int first, int second, string what);
    int span;
    int current = first;
    int next = second;
    int offsets[$];
    int linear = 0;
    int issued;
    logic [31:0] v;
    $display("[inflight_sum] %s: array %0d (domain %0d) hands over to array %0d (domain %0d)",
             what, first, DOMAIN_T[first], second, DOMAIN_T[second]);
    clear_flight_counts();
    reg_write(REG_CTRL, {19'd0, 5'd2, 7'd0, 1'b1});

    // Measure the span of operations of one run alone
    issued = int'(cycle);
    make_due(array_bit(first));
    wait_quiet('1 >> (32 - N), 100_000, what);
    span = last_op[first] - period_start[first];
    check(period_start[first] > issued && span > 0, $sformatf("%s: no run seen on array %0d",
                                                              what, first));
    $display("[inflight_sum] %s: %0d cycles from the first to the last operation of a run", what,
             span);

    // Start the first run, then sweep the start of the next one across its end
    issued = int'(cycle);
    make_due(array_bit(current));
    while (period_start[current] <= issued) @(negedge clk);
    for (int delta = -HANDOVER_EARLY; delta <= HANDOVER_LATE; delta++) begin
      int due_at = period_start[current] + span + delta;
      int limit;
      int source = 0;
      int sources[4] = '{-1, -2, int'(DOMAIN_T[current]), int'(DOMAIN_T[next])};

      // Sample until the write, then write the due bit in its exact cycle
      while (int'(cycle) < due_at - 8) sample_flight(-1, v);
      while (int'(cycle) < due_at) @(negedge clk);
      issued = int'(cycle);
      check(issued == due_at, $sformatf("%s: due bit written at cycle %0d, planned for %0d", what,
                                        issued, due_at));
      make_due(array_bit(next));

      // Sample across the handover until the next run has begun and the current one ended
      limit = issued + 400;
      while ((period_start[next] <= issued || int'(cycle) - last_op[current] <= FLIGHT_GUARD) &&
             int'(cycle) < limit) begin
        sample_flight(sources[source], v);
        source = (source + 1) % 4;
      end
      if (period_start[next] <= issued) begin
        fail($sformatf("%s: array %0d did not start within 400 cycles of its due bit", what,
                       next));
        break;
      end
      offsets.push_back(period_start[next] - last_op[current]);

      // Compare exactly while the next run is alone
      while (int'(cycle) < period_start[next] + 2 * FLIGHT_GUARD) @(negedge clk);
      inflight_group(2, what);
      check_flight_samples(what);
      current = next;
      next = current == first ? second : first;
    end
    wait_quiet('1 >> (32 - N), 100_000, what);
    check_flight_samples(what);

    // Report the offsets between the last operation of one run and the first of the next
    for (int i = 1; i < offsets.size() && offsets[i] == offsets[i-1] + 1; i++) linear = i;
    $display("[inflight_sum] %s: next run began %0d to %0d cycles after the last operation in %0d rounds, then %0d",
             what, offsets[0], offsets[linear], linear + 1,
             linear + 1 < offsets.size() ? offsets[linear+1] : offsets[linear]);
    report_flight_counts(what);
    check(offsets[0] < 0, $sformatf("%s: the first round began only %0d cycles after the end",
                                    what, offsets[0]));
    check(offsets[linear] > 0 && linear + 1 < offsets.size() &&
          offsets[linear+1] > offsets[linear] + 1, $sformatf(
          "%s: start moved one cycle per round up to %0d cycles after the end in %0d of %0d rounds, no held decision",
          what, offsets[linear], linear + 1, offsets.size()));
    check(steady_samples == HANDOVER_EARLY + HANDOVER_LATE + 1, $sformatf(
          "%s: %0d of %0d rounds compared while the next run was alone", what, steady_samples,
          HANDOVER_EARLY + HANDOVER_LATE + 1));
  endtask

  // In-flight registers below the cap, across handovers and under saturated demand
  task automatic test_inflight_sum();
    bit [7:0] used = populated_domains();
    int weights[8] = '{3, 16, 1, 7, 12, 5, 16, 16};
    int caps[3] = '{2, 4, 16};
    int pair = -1;
    int sibling = -1;
    logic [31:0] v;
    test_name = "inflight_sum";
    reset_all();
    empty_irq_cycles = 0;
    empty_irq_first = -1;
    flight_samples.delete();
    bound_checks = 0;
    changing_samples = 0;
    foreach (changing_status[i]) changing_status[i] = 0;
    reg_write(REG_CTRL, {19'd0, 5'd2, 7'd0, 1'b0});
    for (int d = 0; d < int'(DOMAINS); d++) begin
      reg_write(dreg(d, REG_PERIOD), 32'hffff_ffff);
      reg_write(dreg(d, REG_DCTRL), dctrl_word(1'b1, 1'b0, weights[d], 8));
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
    end

    // Start arrays one at a time
    sparse_demand();

    // Hand over between domains and within one
    for (int k = 1; k < int'(N); k++) begin
      if (DEPTH_T[k] != DEPTH_T[0]) continue;
      if (pair < 0 && DOMAIN_T[k] != DOMAIN_T[0]) pair = k;
      if (sibling < 0 && DOMAIN_T[k] == DOMAIN_T[0]) sibling = k;
    end
    if (pair >= 0) handover_sweep(0, pair, "handover between domains");
    else fail("no array of the depth of array 0 in another domain");
    if (sibling >= 0) handover_sweep(0, sibling, "handover within a domain");
    else $display("[inflight_sum] no array of the depth of array 0 shares its domain, not run");

    // Saturated demand at each cap
    reg_write(REG_CTRL, {19'd0, 5'd2, 7'd0, 1'b0});
    for (int d = 0; d < int'(DOMAINS); d++) reg_write(dreg(d, REG_PERIOD), 32'h0);
    foreach (caps[i]) begin
      int reachable = caps[i] < int'(N) ? caps[i] : int'(N);
      string where = $sformatf("saturated at cap %0d", caps[i]);
      $display("[inflight_sum] cap %0d", caps[i]);
      clear_flight_counts();
      reg_write(REG_CTRL, {19'd0, 5'(caps[i]), 7'd0, 1'b1});
      wait_cycles(3000);
      for (int group = 0; group < 150; group++) inflight_group(caps[i], where);
      report_flight_counts(where);
      check(steady_samples >= 50, $sformatf("cap %0d: only %0d steady samples", caps[i],
                                            steady_samples));
      check(steady_totals[reachable] > 0, $sformatf("cap %0d: %0d in flight never sampled",
                                                    caps[i], reachable));
    end
    reg_write(REG_CTRL, {19'd0, 5'd16, 7'd0, 1'b0});
    wait_idle('1 >> (32 - N), 200_000, "inflight_sum");
    check_flight_samples("inflight_sum");
    $display("[inflight_sum] %0d samples checked against the RAM ports, %0d while an array started or ended",
             bound_checks, changing_samples);
    $display("[inflight_sum] STATUS while changing: %0d at the low bound, %0d one above, %0d two above",
             changing_status[0], changing_status[1], changing_status[2]);
    for (int d = 0; d < int'(DOMAINS); d++) if (!used[d]) expect_empty_idle(d, "inflight_sum");
    check_empty_irq("inflight_sum");
    reg_read(REG_STATUS, v);
    check(v[7:0] == 0, $sformatf("inflight_sum: STATUS %08h at rest", v));
  endtask

  // Test names of this file
  bit domain_tests_pending = 1'b0;

  function automatic bit domain_test_named(string list);
    string names[5] = '{"empty_regs", "empty_irq", "empty_sched", "empty_weights", "inflight_sum"};
    string spaced = {" ", list, " "};
    for (int i = 0; i < spaced.len(); i++) if (spaced[i] == "+" || spaced[i] == ",") spaced[i] = " ";
    foreach (names[i]) if (has_word(spaced, names[i])) return 1'b1;
    return 1'b0;
  endfunction

  // Count requested tests as an error until they start, so a missing dispatch cannot pass
  initial begin
    string list;
    @(posedge clk);
    if ($value$plusargs("tests=%s", list) && domain_test_named(list)) begin
      domain_tests_pending = 1'b1;
      errors++;
      $display("[domains] requested, counted as one error until they start");
    end
  end

  task automatic run_domain_tests(string list);
    if (!domain_test_named(list)) return;
    if (domain_tests_pending) begin
      domain_tests_pending = 1'b0;
      errors--;
    end
    // Only the in-flight sums can run when every domain has an array
    if (populated_domains() == 8'hff &&
        (has_word(list, "empty_regs") || has_word(list, "empty_irq") ||
         has_word(list, "empty_sched") || has_word(list, "empty_weights"))) begin
      fail("every domain has an array in this build, so no test of an empty domain can run");
      return;
    end
    if (has_word(list, "empty_regs")) test_empty_regs();
    if (has_word(list, "empty_irq")) test_empty_irq();
    if (has_word(list, "empty_sched")) test_empty_sched();
    if (has_word(list, "empty_weights")) test_empty_weights();
    if (has_word(list, "inflight_sum")) test_inflight_sum();
  endtask
