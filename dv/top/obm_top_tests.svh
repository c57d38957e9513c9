// Top-level tests

  function automatic string choose(bit condition, string if_true, string if_false);
    return condition ? if_true : if_false;
  endfunction

  // Reference model of each array and mode, built on first use
  trsmarch_model models[N][2];

  function automatic trsmarch_model model_of(int k, bit extended);
    if (models[k][extended] == null)
      models[k][extended] = new(int'(DEPTH_T[k]), int'(WIDTH_T[k]), extended);
    return models[k][extended];
  endfunction

  // First operation of a step, in the base mode unless asked
  function automatic int step_start(int k, int step, bit extended = 1'b0);
    return model_of(k, extended).step_first[step];
  endfunction

  function automatic logic [31:0] array_bit(int k);
    return 32'(1) << k;
  endfunction

  function automatic void arm(int k, trig_e kind, longint at, int addr = -1);
    ops_base[k] = rams[k].reads + rams[k].writes - mission_reads[k] - mission_writes[k];
    trig_at[k] = at;
    trig_addr[k] = addr;
    trig_hit[k] = 1'b0;
    trig_kind[k] = kind;
  endfunction

  task automatic wait_hit(int k, int limit);
    int start = int'(cycle);
    while (!trig_hit[k]) begin
      @(negedge clk);
      if (int'(cycle) - start > limit) begin
        fail($sformatf("array %0d trigger at %0d never reached", k, trig_at[k]));
        trig_kind[k] = TRIG_NONE;
        return;
      end
    end
  endtask

  // Start runs on a set of arrays and check a clean pass with exact counts
  task automatic run_clean(logic [31:0] mask, bit [7:0] extended, bit check_stream, string what,
                           int limit = 400_000, bit figures = 1'b0);
    snap_t start_snap[N];
    run_result expected[N];
    counts_t c0[8];
    counts_t c1[8];
    for (int d = 0; d < 8; d++) read_counts(d, c0[d]);
    foreach (agents[k]) begin
      start_snap[k] = snap(k);
      if (mask[k]) expected[k] = model_of(k, extended[DOMAIN_T[k]]).execute(rams[k].clone());
      if (check_stream && mask[k]) begin
        rams[k].log_addr.delete();
        rams[k].log_we.delete();
        rams[k].log_on = 1'b1;
      end
    end
    log_test_only = check_stream;
    make_due(mask);
    wait_quiet(mask, limit, what);
    if (log_test_only) begin
      log_stop = 1'b1;
      while (log_stop) @(negedge clk);
    end
    for (int d = 0; d < 8; d++) read_counts(d, c1[d]);
    foreach (agents[k]) begin
      if (mask[k]) begin
        longint reads;
        longint writes;
        status_t s;
        bit ext = extended[DOMAIN_T[k]];
        int n = int'(DEPTH_T[k]);
        test_counts(k, start_snap[k], reads, writes);
        read_status(k, s);
        check(s.outcome == OUTCOME_PASS && s.fail_mask == expected[k].fail_mask, $sformatf(
              "%s: array %0d outcome %0d mask %h, model mask %h", what, k, s.outcome,
              s.fail_mask, expected[k].fail_mask));
        check(reads == expected[k].reads && writes == expected[k].writes, $sformatf(
              "%s: array %0d test reads %0d writes %0d, model %0d and %0d", what, k, reads,
              writes, expected[k].reads, expected[k].writes));
        check(reads == (ext ? 14 : 10) * n && writes == 4 * n, $sformatf(
              "%s: array %0d test reads %0d writes %0d, required %0d and %0d", what, k, reads,
              writes, (ext ? 14 : 10) * n, 4 * n));
        if (figures) begin
          $display("FIGURE %s_run_reads_array%0d_n%0d %0d target %0d", choose(ext, "extended",
                   "base"), k, n, reads, (ext ? 14 : 10) * n);
          $display("FIGURE %s_run_writes_array%0d_n%0d %0d target %0d", choose(ext, "extended",
                   "base"), k, n, writes, 4 * n);
        end else
          $display("  %s: array %0d %s run, %0d test reads, %0d test writes (n = %0d)", what, k,
                   choose(ext, "extended", "base"), reads, writes, n);
        if (check_stream) begin
          check_op_stream(k, ext, what);
        end
        void'(check_contents(k, what));
      end
    end
    for (int d = 0; d < 8; d++) begin
      int expected_runs = 0;
      foreach (agents[k]) if (mask[k] && DOMAIN_T[k] == d) expected_runs++;
      check(c1[d].runs - c0[d].runs == expected_runs && c1[d].aborts == c0[d].aborts &&
            c1[d].fails == c0[d].fails, $sformatf(
            "%s: domain %0d counted %0d runs, %0d aborts, %0d fails, expected %0d runs", what, d,
            c1[d].runs - c0[d].runs, c1[d].aborts - c0[d].aborts, c1[d].fails - c0[d].fails,
            expected_runs));
    end
  endtask

  function automatic void report_waits(string what);
    int worst = 0;
    longint accesses = 0;
    longint slots = 0;
    foreach (agents[k]) begin
      if (agents[k].max_wait > worst) worst = agents[k].max_wait;
      accesses += agents[k].accepted;
      slots += forced_slots[k];
    end
    $display("FIGURE %s_max_wait %0d target 1 (%0d accesses, %0d forced slots)", what, worst,
             accesses, slots);
    check(worst <= 1, $sformatf("%s: a mission access waited %0d cycles", what, worst));
  endfunction

  function automatic void reset_agent_stats();
    foreach (agents[k]) begin
      agents[k].reset_stats();
      forced_slots[k] = 0;
    end
  endfunction

  // End-to-end runs with exact access counts and the operation order
  task automatic test_e2e();
    test_name = "e2e";
    $display("[e2e] base runs on every array, idle ports");
    reset_all();
    setup();
    run_clean('1 >> (32 - N), 8'h00, 1'b1, "e2e base idle", 400_000, 1'b1);

    $display("[e2e] extended runs under mixed mission reads");
    setup(16, 8'hff);
    reset_agent_stats();
    agents[0].reads(500);
    agents[1].reads(900);
    agents[3].reads(300, 1'b0);
    agents[3].reroll = 1'b1;
    agents[4].idle();
    agents[4].burst_on = 12;
    agents[4].burst_off = 3;
    agents[5].reads(700, 1'b0);
    run_clean(32'h3b, 8'hff, 1'b1, "e2e extended traffic", 400_000, 1'b1);
    report_waits("e2e_traffic");
    foreach (agents[k]) agents[k].idle();

    $display("[e2e] saturated reads, forced slots carry the run");
    setup(16, 8'h00, 1'b1, 1);
    reset_agent_stats();
    agents[0].reads(1000, 1'b0);
    run_clean(32'h1, 8'h00, 1'b0, "e2e saturated", 200_000);
    report_waits("e2e_saturated");
    check(forced_slots[0] > 0, "e2e saturated: no forced slot seen");
    agents[0].idle();
  endtask

  // Check the test operations of an aborted and retried run: the run in table order up to
  // the abort, the model's restore from the map that the run left, then the full retry.
  // The sequencer may grant up to two more run operations after the aborting write.
  function automatic string restore_error(int k, trsmarch_model model, int prefix, int stop,
                                          output int words);
    test_op_t restore[$];
    model.restore_list(model.map_after(prefix), restore);
    words = restore.size() / 2;
    if (stop - prefix != restore.size())
      return $sformatf("%0d restore operations, model %0d", stop - prefix, restore.size());
    foreach (restore[i]) begin
      if (rams[k].log_we[prefix+i] != restore[i].we || rams[k].log_addr[prefix+i] != restore[i].addr)
        return $sformatf("restore operation %0d is %s %0d, model %s %0d", i,
                         rams[k].log_we[prefix+i] ? "w" : "r", rams[k].log_addr[prefix+i],
                         restore[i].we ? "w" : "r", restore[i].addr);
    end
    return "";
  endfunction

  function automatic void check_restore(int k, bit extended, bit aborted, string where);
    trsmarch_model model = model_of(k, extended);
    int total = rams[k].log_addr.size();
    int retry = model.ops.size();
    int stop = total - retry;
    int abort_point = aborted ? int'(directed_at[k]) : stop;
    string why = "";
    string first_why = "";
    int words;
    checks++;
    if (stop < 0 || abort_point > stop) begin
      fail($sformatf("%s: array %0d logged %0d test operations, abort after %0d", where, k,
                     total, abort_point));
      return;
    end
    for (int i = 0; i < retry; i++) begin
      if (rams[k].log_we[stop+i] != model.ops[i].we ||
          rams[k].log_addr[stop+i] != model.ops[i].addr) begin
        fail($sformatf("%s: array %0d retry operation %0d out of order", where, k, i));
        return;
      end
    end
    for (int i = 0; i < abort_point; i++) begin
      if (rams[k].log_we[i] != model.ops[i].we || rams[k].log_addr[i] != model.ops[i].addr) begin
        fail($sformatf("%s: array %0d run operation %0d out of order", where, k, i));
        return;
      end
    end
    for (int extra = 0; extra <= 2; extra++) begin
      int prefix = abort_point + extra;
      if (prefix > stop) break;
      if (extra > 0 && (rams[k].log_we[prefix-1] != model.ops[prefix-1].we ||
                        rams[k].log_addr[prefix-1] != model.ops[prefix-1].addr))
        break;
      why = restore_error(k, model, prefix, stop, words);
      if (why == "") begin
        if (words != 0)
          $display("  %s: array %0d aborted after %0d operations (+%0d), restored %0d words %s from word %0d",
                   where, k, abort_point, extra, words, choose(rams[k].log_addr[prefix] ==
                   rams[k].log_addr[stop-1] - (words - 1), "upward", "downward"),
                   rams[k].log_addr[prefix]);
        return;
      end
      if (extra == 0) first_why = $sformatf("%s (%0d operations after %0d)", why, stop - prefix,
                                            prefix);
    end
    fail($sformatf("%s: array %0d restore order: %s", where, k, first_why));
  endfunction

  // A mission write at every step of the run aborts that array alone
  task automatic test_abort_steps();
    test_name = "abort_steps";
    reset_all();
    for (int mode = 0; mode < 2; mode++) begin
      bit ext = mode == 1;
      setup(16, ext ? 8'hff : 8'h00);
      for (int step = 0; step <= TRS_STEPS + 1; step++) begin
        counts_t c0[8];
        counts_t c1[8];
        string where;
        for (int d = 0; d < 8; d++) read_counts(d, c0[d]);
        agents[0].reads(300);
        agents[1].reads(300, 1'b0);
        agents[3].reads(200);
        foreach (agents[k]) begin
          if (k > 1) continue;
          begin
            longint at;
            if (step == 0) at = 1;
            else if (step > TRS_STEPS) at = model_of(k, ext).ops.size();
            else at = (step_start(k, step - 1, ext) + step_start(k, step, ext)) / 2 + k;
            arm(k, TRIG_WRITE, at);
          end
        end
        where = step == 0 ? "first operation" : (step > TRS_STEPS ? "after the last read" :
                                                 TRS_STEP_NAMES[step-1]);
        $display("[abort_steps] %s mode, mission write at %s", choose(ext, "extended", "base"), where);
        for (int k = 0; k < 2; k++) begin
          rams[k].log_addr.delete();
          rams[k].log_we.delete();
          rams[k].log_on = 1'b1;
        end
        log_test_only = 1'b1;
        make_due(32'h2b);
        wait_hit(0, 100_000);
        wait_hit(1, 100_000);
        wait_quiet(32'h2b, 200_000, where);
        log_stop = 1'b1;
        while (log_stop) @(negedge clk);
        foreach (agents[k]) agents[k].idle();
        wait_cycles(4);
        for (int k = 0; k < 2; k++)
          check_restore(k, ext, step <= TRS_STEPS, where);
        for (int d = 0; d < 8; d++) read_counts(d, c1[d]);
        for (int k = 0; k < 2; k++) begin
          status_t s;
          int expected_aborts = step > TRS_STEPS ? 0 : 1;
          read_status(k, s);
          check(s.outcome == OUTCOME_PASS, $sformatf("%s: array %0d outcome %0d after the retry",
                                                     where, k, s.outcome));
          check(c1[k].runs - c0[k].runs == 1 && c1[k].aborts - c0[k].aborts == expected_aborts &&
                c1[k].fails == c0[k].fails, $sformatf(
                "%s: array %0d counted %0d runs, %0d aborts, %0d fails, expected 1, %0d, 0", where,
                k, c1[k].runs - c0[k].runs, c1[k].aborts - c0[k].aborts,
                c1[k].fails - c0[k].fails, expected_aborts));
          if (expected_aborts == 1)
            check(s.cause == CAUSE_MISSION_WRITE, $sformatf("%s: array %0d cause %0d", where, k,
                                                            s.cause));
          void'(check_contents(k, where));
        end
        for (int k = 3; k < 6; k += 2) begin
          check(c1[k].runs - c0[k].runs == 1 && c1[k].aborts == c0[k].aborts, $sformatf(
                "%s: bystander array %0d counted %0d runs, %0d aborts", where, k,
                c1[k].runs - c0[k].runs, c1[k].aborts - c0[k].aborts));
          void'(check_contents(k, where));
        end
      end
    end
  endtask

  // Requirements corner cases
  task automatic test_corners();
    status_t s;
    counts_t c0;
    counts_t c1;
    int n;
    test_name = "corners";
    reset_all();
    setup();

    // Soft disables while half an array is complemented
    for (int variant = 0; variant < 3; variant++) begin
      int k = 1;
      int d = int'(DOMAIN_T[k]);
      string what;
      int step = variant == 0 ? 1 : (variant == 1 ? 6 : 3);
      n = int'(DEPTH_T[k]);
      what = $sformatf("soft disable by %s in %s", choose(variant == 0, "array enable",
                       choose(variant == 1, "domain enable", "global enable")), TRS_STEP_NAMES[step]);
      $display("[corners] %s", what);
      read_counts(d, c0);
      agents[k].reads(400);
      arm(k, TRIG_FLAG, step_start(k, step) + n);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      case (variant)
        0: reg_write(REG_ARRAY_EN, ~array_bit(k) & ('1 >> (32 - N)));
        1: reg_write(dreg(d, REG_DCTRL), 32'h0000_0100);
        default: reg_write(REG_CTRL, 32'h0000_1000);
      endcase
      wait_quiet(array_bit(k), 50_000, what);
      agents[k].idle();
      read_counts(d, c1);
      read_status(k, s);
      check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_SOFT && s.state == ASTATE_IDLE,
            $sformatf("%s: outcome %0d cause %0d state %0d", what, s.outcome, s.cause, s.state));
      check(c1.aborts - c0.aborts == 1 && c1.runs == c0.runs, $sformatf(
            "%s: %0d aborts and %0d runs counted", what, c1.aborts - c0.aborts, c1.runs - c0.runs));
      void'(check_contents(k, what));
      reg_write(REG_ARRAY_EN, '1);
      setup();
    end

    // Interrupts during reorganization
    for (int variant = 0; variant < 2; variant++) begin
      int k = 0;
      int d = int'(DOMAIN_T[k]);
      string what = choose(variant == 0, "array disable during reorganization",
          "mission write off the edge during reorganization");
      n = int'(DEPTH_T[k]);
      $display("[corners] %s", what);
      read_counts(d, c0);
      agents[k].reads(600);
      arm(k, TRIG_WRITE, step_start(k, 1) + 3 * n / 2, 60);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      arm(k, TRIG_FLAG, 6);
      wait_hit(k, 20_000);
      if (variant == 0) reg_write(REG_ARRAY_EN, ~array_bit(k) & ('1 >> (32 - N)));
      else begin
        access_t acc;
        acc.we = 1'b1;
        acc.addr = 62;
        acc.data = rams[k].random_word();
        agents[k].directed.push_back(acc);
      end
      if (variant == 0) begin
        wait_idle(array_bit(k), 50_000, what);
        read_status(k, s);
        check(s.outcome == OUTCOME_ABORTED && s.state == ASTATE_IDLE, $sformatf(
              "%s: outcome %0d state %0d while disabled", what, s.outcome, s.state));
        void'(check_contents(k, what));
        reg_write(REG_ARRAY_EN, '1);
      end
      wait_quiet(array_bit(k), 50_000, what);
      agents[k].idle();
      read_counts(d, c1);
      read_status(k, s);
        check(s.outcome == OUTCOME_PASS && s.cause == CAUSE_MISSION_WRITE &&
              c1.runs - c0.runs == 1 && c1.aborts - c0.aborts == 1, $sformatf(
              "%s: outcome %0d cause %0d, %0d runs, %0d aborts", what, s.outcome, s.cause,
              c1.runs - c0.runs, c1.aborts - c0.aborts));
      void'(check_contents(k, what));
      reg_write(REG_ARRAY_EN, '1);
    end

    // Mission write between a scan2 fetch and its write-back
    for (int step = 1; step < TRS_STEPS; step++) begin
      int k = 4;
      int d = int'(DOMAIN_T[k]);
      string what;
      if (!(step inside {1, 3, 6, 8})) continue;
      n = int'(DEPTH_T[k]);
      what = $sformatf("mission write between fetch and write-back in %s", TRS_STEP_NAMES[step]);
      $display("[corners] %s", what);
      read_counts(d, c0);
      trig_ops[k] = model_of(k, 1'b0).ops;
      arm(k, TRIG_FETCH_WRITE, step_start(k, step) + n / 2);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      wait_quiet(array_bit(k), 100_000, what);
      read_counts(d, c1);
      read_status(k, s);
      check(s.outcome == OUTCOME_PASS && s.cause == CAUSE_MISSION_WRITE &&
            c1.runs - c0.runs == 1 && c1.aborts - c0.aborts == 1, $sformatf(
            "%s: outcome %0d cause %0d, %0d runs, %0d aborts", what, s.outcome, s.cause,
            c1.runs - c0.runs, c1.aborts - c0.aborts));
      void'(check_contents(k, what));
    end
  endtask

  // Each reset alone
  task automatic test_resets();
    status_t s;
    counts_t c;
    logic [31:0] v;
    int n;
    test_name = "resets";
    reset_all();
    setup();

    // Bist reset in mid-traffic, APB access in the first cycle after it
    $display("[resets] bist reset in mid-traffic");
    foreach (agents[k]) begin
      agents[k].reads(600);
      agents[k].write_pm = 300;
    end
    wait_cycles(50);
    bist_rst_n <= 1'b0;
    wait_cycles(5);
    bist_rst_n <= 1'b1;
    begin
      bit error;
      int ready_edge = 0;
      fork
        apb_transfer(1'b0, REG_ID, '0, v, error, 4'h0, 3'b001, 1'b1);
        for (int i = 1; i <= 8 && ready_edge == 0; i++) begin
          @(posedge clk);
          if (pready) ready_edge = i;
        end
      join
      check(v == OBM_ID_VALUE && !error && ready_edge == 3, $sformatf(
            "APB read set up in the first cycle after bist reset: %h, error %0d, ready at edge %0d",
            v, error, ready_edge));
    end

    // A transfer under way at release completes in the third cycle after it
    $display("[resets] APB transfer held through a bist reset");
    begin
      bit error;
      int ready_edge = 0;
      bist_rst_n <= 1'b0;
      fork
        apb_transfer(1'b0, REG_ID, '0, v, error);
      join_none
      for (int i = 0; i < 6; i++) begin
        @(posedge clk);
        check(!pready, "PREADY high during bist reset");
      end
      @(negedge clk);
      bist_rst_n <= 1'b1;
      for (int i = 1; i <= 8 && ready_edge == 0; i++) begin
        @(posedge clk);
        if (pready) ready_edge = i;
      end
      while (apb_busy) @(negedge clk);
      check(v == OBM_ID_VALUE && ready_edge == 3, $sformatf(
            "APB read held through bist reset: %h, ready at edge %0d after release", v, ready_edge));
    end
    wait_cycles(100);
    foreach (agents[k]) agents[k].idle();
    wait_cycles(4);
    foreach (agents[k]) void'(check_contents(k, "bist reset in mid-traffic"));
    setup();

    // Bist reset in mid-run and in mid-restore
    for (int variant = 0; variant < 2; variant++) begin
      string what = choose(variant == 0, "bist reset in M1 scan2", "bist reset in mid-restore");
      $display("[resets] %s", what);
      n = int'(DEPTH_T[0]);
      agents[0].reads(500);
      agents[1].reads(500);
      if (variant == 0) arm(0, TRIG_FLAG, n + n);
      else begin
        arm(0, TRIG_WRITE, step_start(0, 3) + n, 5);
      end
      arm(1, TRIG_FLAG, 2 * int'(DEPTH_T[1]));
      make_due(32'h3);
      wait_hit(0, 100_000);
      if (variant == 1) begin
        arm(0, TRIG_FLAG, 10);
        wait_hit(0, 100_000);
      end
      wait_hit(1, 100_000);
      bist_rst_n <= 1'b0;
      wait_cycles(3);
      bist_rst_n <= 1'b1;
      reg_read(REG_STATUS, v);
      check(v[8] == 1'b1, $sformatf("%s: STATUS.SETTLING not set after release", what));
      setup();
      wait_quiet(32'h3, 100_000, what);
      agents[0].idle();
      agents[1].idle();
      for (int k = 0; k < 2; k++) begin
        read_status(k, s);
        read_counts(int'(DOMAIN_T[k]), c);
        check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_BIST_RESET && c.aborts == 1 &&
              c.runs == 0, $sformatf(
              "%s: array %0d outcome %0d cause %0d, %0d aborts, %0d runs", what, k, s.outcome,
              s.cause, c.aborts, c.runs));
        void'(check_contents(k, what));
      end
    end

    // Mission reset alone in mid-traffic, mid-run and mid-restore
    for (int variant = 0; variant < 3; variant++) begin
      int k = 1;
      int d = int'(DOMAIN_T[k]);
      string what = choose(variant == 0, "mission reset in mid-traffic", choose(
          variant == 1, "mission reset in M2 scan2", "mission reset in mid-restore"));
      counts_t c0;
      access_t acc;
      $display("[resets] %s", what);
      n = int'(DEPTH_T[k]);
      read_counts(d, c0);
      reset_agent_stats();
      agents[k].reads(500);
      agents[0].reads(500);
      agents[0].write_pm = 200;
      if (variant == 1) begin
        arm(k, TRIG_FLAG, step_start(k, 3) + n / 2);
        make_due(array_bit(k));
        wait_hit(k, 100_000);
      end else if (variant == 2) begin
        arm(k, TRIG_WRITE, step_start(k, 1) + n, 0);
        make_due(array_bit(k));
        wait_hit(k, 100_000);
        arm(k, TRIG_FLAG, 20);
        wait_hit(k, 100_000);
      end else wait_cycles(40);
      mission_rst_n[k] <= 1'b0;
      rams[k].held = 1'b1;
      wait_cycles(variant == 2 ? 1 : 4);
      adopt_contents(k);
      acc.we = 1'b1;
      acc.addr = 0;
      acc.data = rams[k].random_word();
      agents[k].directed.delete();
      agents[k].directed.push_back(acc);
      mission_rst_n[k] <= 1'b1;
      rams[k].held = 1'b0;
      wait_cycles(4);
      check(shadow[k][0] == acc.data, $sformatf(
            "%s: write presented in the first cycle after release not taken", what));
      check(rams[k].held_accesses == 0, $sformatf("%s: %0d RAM accesses during mission reset",
                                                  what, rams[k].held_accesses));
      rams[k].held_accesses = 0;
      wait_quiet(array_bit(k), 100_000, what);
      agents[k].idle();
      agents[0].idle();
      wait_cycles(4);
      report_waits($sformatf("mission_reset_%0d", variant));
      read_counts(d, c);
      read_status(k, s);
      if (variant == 0)
        check(c.aborts == c0.aborts && c.runs == c0.runs, $sformatf(
              "%s: events counted on an idle array", what));
      else
        check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_MISSION_RESET &&
              c.aborts - c0.aborts == 1, $sformatf(
              "%s: outcome %0d cause %0d, %0d aborts", what, s.outcome, s.cause,
              c.aborts - c0.aborts));
      void'(check_contents(k, what));
      void'(check_contents(0, what));
      run_clean(array_bit(k), 8'h00, 1'b0, {what, ", next run"});
    end
  endtask

  // Mission reset of each array alone while the others run
  task automatic test_each_mission_reset();
    status_t s;
    counts_t c0[8];
    counts_t c1[8];
    logic [31:0] runners = 32'h3b;
    test_name = "each_mission_reset";
    reset_all();
    setup();
    for (int k = 0; k < int'(N); k++) begin
      access_t acc;
      int n = int'(DEPTH_T[k]);
      bit runs = runners[k];
      $display("[each_mission_reset] array %0d, %s", k, choose(runs, "in M1 scan2", "idle"));
      for (int d = 0; d < 8; d++) read_counts(d, c0[d]);
      foreach (agents[j]) agents[j].reads(400);
      if (runs) arm(k, TRIG_FLAG, n + n / 2 * 2 + 1);
      make_due(runners);
      if (runs) wait_hit(k, 100_000);
      else wait_cycles(300);
      mission_rst_n[k] <= 1'b0;
      rams[k].held = 1'b1;
      wait_cycles(3);
      adopt_contents(k);
      acc.we = 1'b1;
      acc.addr = n - 1;
      acc.data = rams[k].random_word();
      agents[k].directed.delete();
      agents[k].directed.push_back(acc);
      mission_rst_n[k] <= 1'b1;
      rams[k].held = 1'b0;
      wait_quiet(runners & ~array_bit(k), 200_000, "each mission reset");
      wait_idle(array_bit(k), 200_000, "each mission reset");
      foreach (agents[j]) agents[j].idle();
      wait_cycles(4);
      check(rams[k].held_accesses == 0, $sformatf("array %0d accessed during its mission reset", k));
      rams[k].held_accesses = 0;
      check(shadow[k][n-1] == acc.data, $sformatf(
            "array %0d write in the first cycle after its mission reset not taken", k));
      for (int d = 0; d < 8; d++) read_counts(d, c1[d]);
      foreach (agents[j]) begin
        int d = int'(DOMAIN_T[j]);
        if (!runners[j]) continue;
        read_status(j, s);
        if (j == k)
          check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_MISSION_RESET &&
                c1[d].aborts - c0[d].aborts == 1 && c1[d].runs == c0[d].runs, $sformatf(
                "array %0d reset in its run: outcome %0d cause %0d, %0d aborts, %0d runs", j,
                s.outcome, s.cause, c1[d].aborts - c0[d].aborts, c1[d].runs - c0[d].runs));
        else
          check(s.outcome == OUTCOME_PASS && c1[d].aborts == c0[d].aborts &&
                c1[d].runs - c0[d].runs == 1, $sformatf(
                "array %0d while array %0d was reset: outcome %0d, %0d aborts, %0d runs", j, k,
                s.outcome, c1[d].aborts - c0[d].aborts, c1[d].runs - c0[d].runs));
      end
      foreach (agents[j]) void'(check_contents(j, "each mission reset"));
    end
  endtask

  // Result line of one review case
  int section_errors;

  function automatic void section_report(string name);
    $display("REVIEW %s %s", name, choose(errors == section_errors, "passed", "FAILED"));
  endfunction

  // Design review findings seen at the top
  task automatic test_review();
    status_t s;
    counts_t c0;
    counts_t c1;
    logic [31:0] v;
    int n;
    test_name = "review";
    reset_all();
    setup();

    // DR-1 and DR-8: abort in every element after a completed run, then a clean run
    $display("[review] DR-1 and DR-8: abort in each step after a completed run");
    section_errors = errors;
    for (int step = 0; step < TRS_STEPS; step++) begin
      n = int'(DEPTH_T[3]);
      run_clean(array_bit(3), 8'h00, 1'b0, "DR-1 completed run");
      read_counts(3, c0);
      arm(3, TRIG_WRITE, step_start(3, step) + (step == 2 ? 2 : 1));
      make_due(array_bit(3));
      wait_hit(3, 100_000);
      wait_quiet(array_bit(3), 100_000, "DR-1");
      read_counts(3, c1);
      read_status(3, s);
      check(s.outcome == OUTCOME_PASS && c1.aborts - c0.aborts == 1 && c1.runs - c0.runs == 1 &&
            c1.fails == c0.fails, $sformatf(
            "DR-1/DR-8 %s: outcome %0d, %0d aborts, %0d runs, %0d fails", TRS_STEP_NAMES[step],
            s.outcome, c1.aborts - c0.aborts, c1.runs - c0.runs, c1.fails - c0.fails));
      void'(check_contents(3, "DR-1"));
    end
    section_report("DR-1");
    section_report("DR-8");

    // DR-2: hot edge word under saturated reads
    $display("[review] DR-2: restore with a hot edge word under saturated reads");
    section_errors = errors;
    begin
      int k = 0;
      int start;
      n = int'(DEPTH_T[k]);
      setup(16, 8'h00, 1'b1, 1, 0);
      read_counts(k, c0);
      agents[k].reads(500);
      arm(k, TRIG_WRITE, step_start(k, 1) + 80, 50);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      agents[k].reads(990);
      agents[k].hot_addr = 7;
      agents[k].hot_period = 8;
      reg_write(REG_ARRAY_EN, ~array_bit(k) & ('1 >> (32 - N)));
      start = int'(cycle);
      $display("  DR-2 abort taken: %s", polarity_picture(k));
      for (int i = 0; i < 6; i++) begin
        reg_read(REG_ARRAY_INFLIGHT, v);
        if (!v[k]) break;
        wait_cycles(5000);
        $display("  DR-2 after %0d cycles: %s, %0d test operations", int'(cycle) - start,
                 polarity_picture(k), test_ops(k));
      end
      wait_idle(array_bit(k), 30_000, "DR-2");
      $display("  DR-2 restore ended after %0d cycles", int'(cycle) - start);
      agents[k].idle();
      wait_cycles(4);
      read_status(k, s);
      check(s.outcome == OUTCOME_ABORTED && s.state == ASTATE_IDLE, $sformatf(
            "DR-2: outcome %0d state %0d", s.outcome, s.state));
      void'(check_contents(k, "DR-2"));
      reg_write(REG_ARRAY_EN, '1);
      wait_quiet(array_bit(k), 30_000, "DR-2 retry");
    end
    section_report("DR-2");

    // DR-3: mission reset in mid-restore, a write in the first cycle after it
    $display("[review] DR-3: mission reset in mid-restore with a write right after");
    section_errors = errors;
    for (int rep = 0; rep < 4; rep++) begin
      int k = 0;
      access_t acc;
      n = int'(DEPTH_T[k]);
      setup();
      arm(k, TRIG_WRITE, step_start(k, 3) + n + 2 * rep, 1);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      arm(k, TRIG_FLAG, 1 + rep);
      wait_hit(k, 10_000);
      mission_rst_n[k] <= 1'b0;
      rams[k].held = 1'b1;
      wait_cycles(1);
      adopt_contents(k);
      acc.we = 1'b1;
      acc.addr = 0;
      acc.data = rams[k].random_word();
      agents[k].directed.delete();
      agents[k].directed.push_back(acc);
      mission_rst_n[k] <= 1'b1;
      rams[k].held = 1'b0;
      wait_quiet(array_bit(k), 100_000, "DR-3");
      wait_cycles(20);
      check(rams[k].held_accesses == 0, "DR-3: RAM access during mission reset");
      rams[k].held_accesses = 0;
      check(rams[k].mem[0] == acc.data && shadow[k][0] == acc.data, $sformatf(
            "DR-3: word 0 holds %h after the write of %h", rams[k].mem[0], acc.data));
      void'(check_contents(k, "DR-3"));
    end
    section_report("DR-3");

    // DR-4: saturated port with forced slots off, from the first operation and in mid-run
    section_errors = errors;
    for (int variant = 0; variant < 2; variant++) begin
      int k = 1;
      int d = int'(DOMAIN_T[k]);
      string what = "DR-4 saturated in mid-run";
      if (variant == 0) what = "DR-4 saturated from the start";
      $display("[review] %s", what);
      n = int'(DEPTH_T[k]);
      setup(16, 8'h00, 1'b0, 32, 200, '1, 3);
      reg_write(dreg(d, REG_IRQ_STATUS), 32'h3);
      read_counts(d, c0);
      if (variant == 0) begin
        agents[k].reads(1000);
        wait_cycles(4);
        make_due(array_bit(k));
      end else begin
        arm(k, TRIG_FLAG, n + 20);
        make_due(array_bit(k));
        wait_hit(k, 100_000);
        agents[k].reads(1000);
      end
      wait_cycles(3000);
      read_status(k, s);
      read_counts(d, c1);
      reg_read(dreg(d, REG_IRQ_STATUS), v);
      check(s.cause == CAUSE_STALLED && c1.aborts - c0.aborts >= 3 && s.starved && v[1] &&
            irq[d], $sformatf(
            "%s: cause %0d, %0d aborts, starved %0d, irq status %h, irq %0d", what, s.cause,
            c1.aborts - c0.aborts, s.starved, v, irq[d]));
      agents[k].idle();
      wait_quiet(array_bit(k), 100_000, what);
      read_status(k, s);
      check(s.outcome == OUTCOME_PASS && !s.starved, $sformatf(
            "%s: outcome %0d starved %0d once the port idles", what, s.outcome, s.starved));
      void'(check_contents(k, what));
    end
    section_report("DR-4");

    // DR-6: bist reset with cap-many runs in scan2, then a domain disable in the restore
    $display("[review] DR-6: bist reset with cap-many runs in scan2");
    section_errors = errors;
    begin
      logic [31:0] inflight;
      int max_inflight = 0;
      int extra = 0;
      setup(2);
      agents[0].reads(800);
      agents[1].reads(800);
      arm(0, TRIG_FLAG, int'(DEPTH_T[0]) + int'(DEPTH_T[0]) / 2 * 2);
      arm(1, TRIG_FLAG, int'(DEPTH_T[1]) + int'(DEPTH_T[1]) / 2 * 2);
      make_due(32'h3);
      wait_hit(0, 100_000);
      wait_hit(1, 100_000);
      bist_rst_n <= 1'b0;
      wait_cycles(2);
      bist_rst_n <= 1'b1;
      setup(2);
      make_due(32'h38);
      reg_write(dreg(0, REG_DCTRL), 32'h0000_0100);
      for (int i = 0; i < 200; i++) begin
        reg_read(REG_ARRAY_INFLIGHT, inflight);
        if ($countones(inflight) > max_inflight) max_inflight = $countones(inflight);
        if ((inflight & 32'h3) == 0) break;
      end
      agents[0].idle();
      agents[1].idle();
      wait_quiet(32'h3b, 200_000, "DR-6");
      read_status(0, s);
      check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_BIST_RESET, $sformatf(
            "DR-6: array 0 outcome %0d cause %0d", s.outcome, s.cause));
      read_counts(0, c1);
      check(c1.runs == 0, "DR-6: array 0 ran on a disabled domain");
      check(max_inflight <= 2, $sformatf("DR-6: %0d arrays in flight at cap 2", max_inflight));
      for (int k = 0; k < int'(N); k++) if (k != 2) void'(check_contents(k, "DR-6"));
    end
    section_report("DR-6");

    // DR-10: queuing master at 90% load with forced slots
    $display("[review] DR-10: queuing master at 90%% load with forced slots");
    section_errors = errors;
    setup(16, 8'hff, 1'b1, 1);
    reset_agent_stats();
    agents[1].reads(900);
    agents[4].reads(950);
    run_clean(32'h12, 8'hff, 1'b0, "DR-10");
    report_waits("DR-10");
    agents[1].idle();
    agents[4].idle();
    section_report("DR-10");

    // DR-14: forced slot, one-cycle mission reset, next forced slot spacing
    $display("[review] DR-14: forced slot spacing across a mission reset");
    section_errors = errors;
    begin
      int k = 4;
      int resets = 0;
      setup(16, 8'h00, 1'b1, 1);
      agents[k].reads(970);
      for (int rep = 0; rep < 3; rep++) begin
        longint slots = forced_slots[k];
        make_due(array_bit(k));
        for (int i = 0; i < 20000 && forced_slots[k] == slots; i++) @(posedge clk);
        @(negedge clk);
        if (forced_slots[k] == slots) continue;
        mission_rst_n[k] <= 1'b0;
        rams[k].held = 1'b1;
        @(negedge clk);
        adopt_contents(k);
        mission_rst_n[k] <= 1'b1;
        rams[k].held = 1'b0;
        resets++;
        wait_quiet(array_bit(k), 100_000, "DR-14");
      end
      agents[k].idle();
      check(resets == 3, $sformatf("DR-14: only %0d forced slots to reset after", resets));
      void'(check_contents(k, "DR-14"));
    end
    section_report("DR-14");

    // A restore on a permanently busy port parks and frees its slot
    $display("[review] a restore on a permanently busy port parks and frees its slot");
    section_errors = errors;
    begin
      int k = 0;
      counts_t other0;
      counts_t other1;
      n = int'(DEPTH_T[k]);
      setup(1, 8'h00, 1'b1, 32, 300);
      read_counts(0, c0);
      read_counts(3, other0);
      arm(k, TRIG_WRITE, step_start(k, 1) + n, 10);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      agents[k].reads(1000);
      wait_cycles(1000);
      read_status(k, s);
      reg_read(REG_ARRAY_INFLIGHT, v);
      check(s.starved && c0.aborts < 100, $sformatf("park: starved %0d", s.starved));
      make_due(array_bit(3));
      wait_cycles(4000);
      read_counts(3, other1);
      check(other1.runs - other0.runs == 1, $sformatf(
            "park: array 3 ran %0d times while array 0 parked at cap 1", other1.runs - other0.runs));
      read_counts(0, c1);
      check(c1.aborts - c0.aborts >= 1, $sformatf("park: %0d aborts counted", c1.aborts - c0.aborts));
      agents[k].idle();
      wait_quiet(array_bit(k), 100_000, "park");
      read_status(k, s);
      check(s.outcome == OUTCOME_PASS && !s.starved, $sformatf(
            "park: outcome %0d starved %0d after the port idles", s.outcome, s.starved));
      void'(check_contents(k, "park"));
    end

    section_report("restore on a busy port parks and frees its slot");

    // A failure proved before an abort is reported in ABORTED and counted as a fail
    $display("[review] a failure proved before an abort is reported in ABORTED");
    section_errors = errors;
    begin
      int k = 5;
      int d = int'(DOMAIN_T[k]);
      fault_t f;
      run_result expected;
      logic [31:0] entry;
      n = int'(DEPTH_T[k]);
      setup();
      reg_write(dreg(d, REG_IRQ_STATUS), 32'h3);
      read_counts(d, c0);
      f = '{kind: F_SAF, vword: 17, vbit: 3, aword: -1, abit: 0, avalue: 0, vvalue: 0, sense: 0,
            on_read: 0};
      f.vvalue = rams[k].mem[17][3];
      rams[k].inject(f);
      faulty[k] = 1'b1;

      // Expect the compares closed by the middle of M3, where the disable is written
      expected = model_of(k, 1'b0).execute(rams[k].clone(), step_start(k, 4) + n / 2);
      check(expected.fail_mask != 0, "fail before abort: model proves nothing before the abort");
      reg_write(REG_ARRAY_EN, ~array_bit(k) & ('1 >> (32 - N)));
      reg_write(REG_ARRAY_EN, '1);
      arm(k, TRIG_FLAG, step_start(k, 4) + n / 2);
      make_due(array_bit(k));
      wait_hit(k, 100_000);
      reg_write(REG_ARRAY_EN, ~array_bit(k) & ('1 >> (32 - N)));
      wait_quiet(array_bit(k), 100_000, "fail before abort");
      read_status(k, s);
      read_counts(d, c1);
      reg_read(dreg(d, REG_IRQ_STATUS), v);
      reg_read(REG_LOG_ENTRY0, entry);
      check(s.outcome == OUTCOME_ABORTED && s.cause == CAUSE_SOFT &&
            s.fail_mask == expected.fail_mask && s.first_pair == expected.first_pair &&
            c1.fails - c0.fails == 1 && c1.aborts - c0.aborts == 1 && v[0] && irq[d] && entry[31] &&
            entry[6:0] == 7'(k) && entry[11] && entry[23:16] == expected.fail_mask, $sformatf(
            "fail before abort: outcome %0d cause %0d mask %h pair %0d, model mask %h pair %0d, %0d fails, irq %h, log %h",
            s.outcome, s.cause, s.fail_mask, s.first_pair, expected.fail_mask,
            expected.first_pair, c1.fails - c0.fails, v, entry));
      rams[k].clear_faults();
      reg_write(REG_ARRAY_EN, '1);
    end
    section_report("failure before an abort reported in ABORTED");
  endtask

  task automatic run_tests(string list);
    bit all = list == "all";
    for (int i = 0; i < list.len(); i++) if (list[i] == "+" || list[i] == ",") list[i] = " ";
    list = {" ", list, " "};
    check_names(list);
    if (all || has_word(list, "e2e")) test_e2e();
    if (all || has_word(list, "abort_steps")) test_abort_steps();
    if (all || has_word(list, "corners")) test_corners();
    if (all || has_word(list, "resets")) test_resets();
    if (all || has_word(list, "each_reset")) test_each_mission_reset();
    if (all || has_word(list, "review")) test_review();
    if (has_word(list, "detect")) test_detect();
    run_domain_tests(list);
  endtask

  // Refuse a test name that no task runs, so a misspelt run cannot pass empty
  function automatic void check_names(string list);
    string known = {
      " all e2e abort_steps corners resets each_reset review detect empty_regs empty_irq",
      " empty_sched empty_weights inflight_sum "
    };
    int first = -1;
    for (int i = 0; i < list.len(); i++) begin
      if (list[i] != " " && first < 0) first = i;
      if (list[i] == " " && first >= 0) begin
        if (!has_word(known, list.substr(first, i - 1)))
          fail($sformatf("unknown test name %s", list.substr(first, i - 1)));
        first = -1;
      end
    end
  endfunction

  function automatic bit has_word(string list, string word);
    string key = {" ", word, " "};
    for (int i = 0; i + key.len() <= list.len(); i++) if (list.substr(i, i + key.len() - 1) == key)
      return 1'b1;
    return 1'b0;
  endfunction

  `include "obm_top_detect.svh"
