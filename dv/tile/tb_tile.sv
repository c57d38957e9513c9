// Tile testbench

module tb_tile
  import obm_pkg::*;
  import obm_tb_pkg::*;
#(
    parameter int unsigned DEPTH = 100,
    parameter int unsigned WIDTH = 13,
    parameter bit EXTENDED_EN = 1,
    parameter bit FORCED_SLOT_EN = 1,
    parameter bit DIRECTED = 1
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned INDEX = 5;
  localparam longint unsigned WATCHDOG = 64'd20_000_000;

  typedef enum int {
    TRAFFIC_OFF,
    TRAFFIC_RANDOM,
    TRAFFIC_SATURATE,
    TRAFFIC_HOT_EDGE
  } traffic_e;

  typedef struct {
    bit we;
    int unsigned addr;
    word_t data;
    longint unsigned not_before;
  } mission_op_t;

  // Clock and DUT
  logic clk = 1'b0;
  always #1 clk = ~clk;

  logic bist_rst_n;
  logic mission_rst_n;
  logic m_req;
  logic m_we;
  logic [AW-1:0] m_addr;
  logic [WIDTH-1:0] m_wdata;
  logic m_ready;
  logic [WIDTH-1:0] m_rdata;
  logic m_rvalid;

  obm_cmd_if cmd ();
  obm_evt_if evt ();

  obm_tile #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .EXTENDED_EN(EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN)
  ) dut (
      .clk_i(clk),
      .bist_rst_ni(bist_rst_n),
      .mission_rst_ni(mission_rst_n),
      .array_id_i(OBM_ARRAY_W'(INDEX)),
      .m_req_i(m_req),
      .m_we_i(m_we),
      .m_addr_i(m_addr),
      .m_wdata_i(m_wdata),
      .m_ready_o(m_ready),
      .m_rdata_o(m_rdata),
      .m_rvalid_o(m_rvalid),
      .cmd(cmd),
      .evt(evt)
  );

  // Testbench state
  ram_state ram;
  longint unsigned cycle = 0;
  int errors = 0;
  word_t shadow[DEPTH];
  bit known[DEPTH];
  word_t rd_expect[$];
  bit rd_known[$];
  mission_op_t directed[$];
  obm_evt_t events[$];
  traffic_e traffic = TRAFFIC_OFF;
  int unsigned read_pct = 0;
  int unsigned write_permille = 0;
  int unsigned ready_pct = 100;
  bit accepted_q = 1'b0;
  bit accepted_we = 1'b0;
  int accepted_addr = 0;
  int unsigned ops_count = 0;
  int unsigned run_ops_total = 0;
  int test_addr[$];
  bit test_we[$];
  event ops_tracked;
  longint unsigned ram_reads_base = 0;
  longint unsigned ram_writes_base = 0;
  int unsigned mission_reads = 0;
  int unsigned mission_writes = 0;
  int unsigned hot_phase = 0;
  bit hot_down = 1'b0;
  longint unsigned start_cycle = 0;
  longint unsigned first_access_cycle = 0;
  longint unsigned final_read_cycle = 0;
  longint unsigned evt_rise_cycle = 0;
  bit evt_valid_q = 1'b0;
  bit monitor_on = 1'b0;
  bit first_cycle_write = 1'b0;
  longint unsigned mission_write_cycle = 0;
  longint unsigned command_cycle = 0;
  bit edge_armed = 1'b0;
  bit edge_pending = 1'b0;
  int unsigned edge_delay = 0;
  longint unsigned edge_fire_cycle = 0;
  int unsigned edge_fire_addr = 0;
  longint unsigned last_forced = 0;
  bit forced_seen = 1'b0;
  bit after_mission_reset = 1'b0;
  int unsigned forced_slots = 0;
  bit abort_armed = 1'b0;
  int unsigned abort_ops = 0;
  int unsigned abort_delay = 0;
  int unsigned abort_addr = 0;
  longint unsigned write_cycles[$];
  int unsigned write_addrs[$];
  int unsigned clean_reorg_writes = 0;
  int unsigned wb_refused_count = 0;
  int unsigned review_passed = 0;
  int unsigned review_failed = 0;

  function automatic word_t random_word();
    return ram.random_word();
  endfunction

  // Edge of the restore under way: the complemented word nearest the break, in the
  // direction that the model gives for the hot-edge test
  function automatic int hot_edge();
    int edge_word = -1;
    for (int a = 0; a < int'(DEPTH); a++) begin
      if (known[a] && ram.mem[a] != shadow[a] && (edge_word < 0 || hot_down)) edge_word = a;
    end
    return edge_word;
  endfunction

  // Fail and report
  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
    stop_at_error($sformatf("TEST FAILED: %0d errors, stopped at cycle %0d", errors, cycle));
  endtask

  // Take the test operation of the last cycle from the RAM model. The port carries one
  // access per cycle, so a logged access that the mission did not make is a test grant.
  task automatic track_test_ops();
    if (ram.log_addr.size() > 1) fail("more than one RAM access in a cycle");
    if (accepted_q && ram.log_addr.size() == 0) fail("accepted mission access missing at the RAM");
    if (accepted_q && ram.log_addr.size() != 0 &&
        (ram.log_we[0] != accepted_we || ram.log_addr[0] != accepted_addr))
      fail($sformatf("mission %s of word %0d reached the RAM as %s of word %0d",
                     accepted_we ? "write" : "read", accepted_addr, ram.log_we[0] ? "write" : "read",
                     ram.log_addr[0]));
    if (ram.log_addr.size() != 0 && !accepted_q) begin
      if (ops_count == 0) first_access_cycle = cycle;
      if (edge_armed && ops_count >= abort_ops && !ram.log_we[0]) begin
        edge_fire_cycle = cycle + edge_delay;
        edge_fire_addr = ram.log_addr[0];
        edge_armed = 1'b0;
        edge_pending = 1'b1;
      end
      test_addr.push_back(ram.log_addr[0]);
      test_we.push_back(ram.log_we[0]);
      ops_count++;
      if (ops_count == run_ops_total) final_read_cycle = cycle;
    end
    ram.log_addr.delete();
    ram.log_we.delete();
    ->ops_tracked;
  endtask

  // Mission driver
  always @(negedge clk) begin
    mission_op_t op;
    if (monitor_on) track_test_ops();
    if (!(m_req && !accepted_q)) begin
      m_req <= 1'b0;
      m_we <= 1'b0;
      if (edge_pending && cycle == edge_fire_cycle) begin
        m_req <= 1'b1;
        m_we <= 1'b1;
        m_addr <= AW'(edge_fire_addr);
        m_wdata <= WIDTH'(random_word());
        edge_pending <= 1'b0;
      end else if (abort_armed && ops_count == abort_ops && abort_delay == 0) begin
        m_req <= 1'b1;
        m_we <= 1'b1;
        m_addr <= AW'(abort_addr);
        m_wdata <= WIDTH'(random_word());
        abort_armed <= 1'b0;
      end else if (directed.size() != 0 && cycle >= directed[0].not_before) begin
        op = directed.pop_front();
        m_req <= 1'b1;
        m_we <= op.we;
        m_addr <= AW'(op.addr);
        m_wdata <= WIDTH'(op.data);
      end else begin
        unique case (traffic)
          TRAFFIC_RANDOM: begin
            m_req <= ($urandom_range(99) < read_pct);
            m_addr <= AW'($urandom_range(DEPTH - 1));
            if ($urandom_range(999) < write_permille) begin
              m_req <= 1'b1;
              m_we <= 1'b1;
              m_wdata <= WIDTH'(random_word());
            end
          end
          TRAFFIC_SATURATE: begin
            m_req <= 1'b1;
            m_addr <= AW'($urandom_range(DEPTH - 1));
          end
          TRAFFIC_HOT_EDGE: begin
            m_req <= (hot_phase % 16 != 15);
            m_addr <= AW'($urandom_range(DEPTH - 1));
            hot_phase <= hot_phase + 1;
            if (hot_phase % 8 == 7 && hot_edge() >= 0) begin
              m_we <= 1'b1;
              m_addr <= AW'(hot_edge());
              m_wdata <= WIDTH'(random_word());
            end
          end
          default: ;
        endcase
      end
      if (abort_armed && ops_count == abort_ops && abort_delay != 0) begin
        abort_delay <= abort_delay - 1;
      end
    end
    evt.ready <= ($urandom_range(99) < ready_pct);
  end

  // Monitor: mission data, restore write-backs, forced slots, events
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
    if (monitor_on) sample();
  end

  task automatic sample();

    if (m_rvalid) begin
      if (rd_expect.size() == 0) begin
        fail("mission read data without a request");
      end else begin
        word_t exp = rd_expect.pop_front();
        bit k = rd_known.pop_front();
        if (k && (word_t'(m_rdata) != exp)) begin
          fail($sformatf("mission read returned %h, expected %h", m_rdata, exp));
        end
      end
    end
    accepted_q = m_req && m_ready && mission_rst_n;
    accepted_we = m_we;
    accepted_addr = int'(m_addr);
    if (accepted_q) begin
      if (m_we) begin
        shadow[m_addr] = word_t'(m_wdata);
        known[m_addr] = 1'b1;
        mission_write_cycle = cycle;
        mission_writes++;
        write_cycles.push_back(cycle);
        write_addrs.push_back(int'(m_addr));
        if (dut.map.reorg && !dut.map.dirty) clean_reorg_writes++;
      end else begin
        rd_expect.push_back(shadow[m_addr]);
        rd_known.push_back(known[m_addr]);
        mission_reads++;
      end
    end

    if (dut.map.wb_refused) wb_refused_count++;

    if (mission_rst_n && !after_mission_reset && !m_ready) begin
      if (forced_seen && (cycle - last_forced < 32)) begin
        fail($sformatf("forced slots %0d cycles apart", cycle - last_forced));
      end
      forced_seen = 1'b1;
      last_forced = cycle;
      forced_slots++;
    end
    if (!mission_rst_n) begin
      forced_seen = 1'b1;
      last_forced = cycle;
    end
    if (after_mission_reset && m_req && m_we && !m_ready) first_cycle_write = 1'b1;
    after_mission_reset = !mission_rst_n;

    if (!bist_rst_n) return;
    if (evt.valid && !evt_valid_q) evt_rise_cycle = cycle;
    evt_valid_q = evt.valid && !evt.ready;
    if (evt.valid && evt.ready) begin
      obm_evt_t e = evt.evt;
      $display("[%0d] event %s cause %s fail %0d mask %08b pair %0d", cycle, e.kind.name(),
               e.cause.name(), e.fail, e.fail_mask, e.first_pair);
      if (e.array != OBM_ARRAY_W'(INDEX)) fail("event carries the wrong array index");
      events.push_back(e);
    end
  endtask

  // Commands
  task automatic send_cmd(obm_cmd_op_e op, obm_mode_e mode = MODE_BASE, bit force_en = 1,
                          int unsigned force_wait = 32, int unsigned stall_limit = 4096);
    @(negedge clk);
    command_cycle = cycle + 1;
    if (op == CMD_START) start_cycle = command_cycle;
    cmd.valid <= 1'b1;
    cmd.cmd <= '0;
    cmd.cmd.op <= op;
    cmd.cmd.array <= OBM_ARRAY_W'(INDEX);
    cmd.cmd.mode <= mode;
    cmd.cmd.force_en <= force_en;
    cmd.cmd.force_wait <= OBM_FORCE_WAIT_W'(force_wait);
    cmd.cmd.stall_limit <= OBM_STALL_W'(stall_limit);
    @(negedge clk);
    cmd.valid <= 1'b0;
  endtask

  task automatic clear_counts();
    ops_count = 0;
    test_addr.delete();
    test_we.delete();
    ram_reads_base = ram.reads;
    ram_writes_base = ram.writes;
    mission_reads = 0;
    mission_writes = 0;
    write_cycles.delete();
    write_addrs.delete();
  endtask

  task automatic start_run(obm_mode_e mode);
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
    clear_counts();
    run_ops_total = model.ops.size();
    send_cmd(CMD_START, mode);
  endtask

  // Wait for the next event and check its kind and cause
  task automatic expect_event(obm_evt_kind_e kind, obm_cause_e cause, output obm_evt_t e,
                              input longint unsigned timeout = 2_000_000);
    longint unsigned limit = cycle + timeout;
    while (events.size() == 0 && cycle < limit) @(posedge clk);
    if (events.size() == 0) begin
      fail($sformatf("no %s event within %0d cycles", kind.name(), timeout));
      e = '0;
      return;
    end
    e = events.pop_front();
    if (e.kind != kind) fail($sformatf("got %s, expected %s", e.kind.name(), kind.name()));
    if (kind != EVT_DONE && e.cause != cause) begin
      fail($sformatf("got cause %s, expected %s", e.cause.name(), cause.name()));
    end
  endtask

  task automatic expect_quiet(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    if (events.size() != 0) begin
      fail($sformatf("unexpected event %s", events[0].kind.name()));
      events.delete();
    end
  endtask

  // Raw memory contents against the mission shadow. A dirty map leaves complemented words,
  // so this also checks that the map is clean wherever the shadow is known.
  task automatic check_contents(string where);
    int bad = 0;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      if (known[a] && ram.mem[a] != shadow[a]) begin
        if (bad < 4)
          fail($sformatf("%s: word %0d holds %h, expected %h", where, a, ram.mem[a], shadow[a]));
        bad++;
      end
    end
  endtask

  // Raw memory contents against a copy that the reference model ran on
  task automatic check_model_contents(string where, ram_state expected);
    int bad = 0;
    foreach (expected.mem[a]) begin
      if (ram.mem[a] != expected.mem[a]) begin
        if (bad < 4)
          fail($sformatf("%s: word %0d holds %h, model %h", where, a, ram.mem[a],
                         expected.mem[a]));
        bad++;
      end
    end
  endtask

  // Fill the memory through the RAM model, no access counted
  task automatic preload();
    for (int unsigned a = 0; a < DEPTH; a++) begin
      word_t w = random_word();
      ram.mem[a] = w;
      shadow[a] = w;
      known[a] = 1'b1;
    end
  endtask

  task automatic wait_idle_traffic();
    traffic = TRAFFIC_OFF;
    directed.delete();
    while (m_req || rd_expect.size() != 0) @(posedge clk);
  endtask

  task automatic wait_directed();
    while (directed.size() != 0) @(posedge clk);
    wait_idle_traffic();
  endtask

  task automatic mission_reset_pulse(int unsigned cycles);
    @(negedge clk);
    mission_rst_n <= 1'b0;
    repeat (cycles) @(negedge clk);
    mission_rst_n <= 1'b1;
    for (int unsigned a = 0; a < DEPTH; a++) known[a] = 1'b0;
    rd_expect.delete();
    rd_known.delete();
  endtask

  // Check the test accesses of a finished run against the model
  task automatic check_counts(string name, trsmarch_model model, int unsigned restored = 0);
    int test_reads = int'(ram.reads - ram_reads_base) - int'(mission_reads) - int'(restored);
    int test_writes = int'(ram.writes - ram_writes_base) - int'(mission_writes) - int'(restored);
    $display("  %s: test reads %0d (model %0d), test writes %0d (model %0d)", name, test_reads,
             model.reads(), test_writes, model.writes());
    if (test_reads != model.reads() || test_writes != model.writes()) begin
      fail({name, ": access counts differ from the model"});
    end
    if (test_reads != (model.extended ? 14 : 10) * DEPTH || test_writes != 4 * DEPTH) begin
      fail($sformatf("%s: access counts differ from the required %0d reads and %0d writes", name,
                     (model.extended ? 14 : 10) * DEPTH, 4 * DEPTH));
    end
  endtask

  // One fault-free run with optional mission reads
  task automatic clean_run(string name, obm_mode_e mode, int unsigned reads_pct = 0,
                           bit print_timing = 0);
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
    ram_state copy = ram.clone();
    run_result expected = model.execute(copy);
    obm_evt_t e;
    longint unsigned t0;
    if (reads_pct != 0) begin
      traffic = TRAFFIC_RANDOM;
      read_pct = reads_pct;
    end
    start_run(mode);
    t0 = cycle;
    expect_event(EVT_DONE, CAUSE_NONE, e);
    wait_idle_traffic();
    if (e.fail != (expected.fail_mask != '0) || e.fail_mask != expected.fail_mask ||
        int'(e.first_pair) != expected.first_pair)
      fail($sformatf("%s: mask %08b pair %0d, model mask %08b pair %0d", name, e.fail_mask,
                     e.first_pair, expected.fail_mask, expected.first_pair));
    check_counts(name, model);
    check_test_log(name, model, model.ops.size());
    check_contents(name);
    if (mission_writes == 0) check_model_contents(name, copy);
    if (print_timing) begin
      $display("  %s: run took %0d cycles, model idle-port minimum %0d", name, cycle - t0,
               model.idle_cycles());
      $display("  %s: START command to first RAM access %0d cycles", name,
               first_access_cycle - start_cycle);
      $display("  %s: final read to DONE valid at the tile port %0d cycles", name,
               evt_rise_cycle - final_read_cycle);
    end
  endtask

  // Abort a run at op index k (plus delay cycles) with a mission write and check the restore
  task automatic abort_case(string name, obm_mode_e mode, int unsigned k, int unsigned delay,
                            int unsigned addr, int unsigned reads_pct, output obm_evt_t e);
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
    traffic = (reads_pct != 0) ? TRAFFIC_RANDOM : TRAFFIC_OFF;
    read_pct = reads_pct;
    abort_ops = k;
    abort_delay = delay;
    abort_addr = addr;
    abort_armed = 1'b1;
    start_run(mode);
    expect_event(EVT_ABORTED, CAUSE_MISSION_WRITE, e);
    wait_idle_traffic();
    if (abort_armed) fail({name, ": abort write never issued"});
    abort_armed = 1'b0;

    check_test_log(name, model, k);
    check_contents(name);
  endtask

  // True when the test log is the run cut after op p, then the model's restore of the map
  // that the cut run left
  function automatic bit cut_fits(trsmarch_model model, int p);
    test_op_t restore[$];
    if (p > test_addr.size() || p > model.ops.size()) return 1'b0;
    for (int i = 0; i < p; i++) begin
      if (test_we[i] != model.ops[i].we || test_addr[i] != model.ops[i].addr) return 1'b0;
    end
    model.restore_list(model.map_after(p), restore);
    if (test_addr.size() != p + restore.size()) return 1'b0;
    foreach (restore[i]) begin
      if (test_we[p+i] != restore[i].we || test_addr[p+i] != restore[i].addr) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Latest cut that fits the test log, or -1. The restore of a word repeats the fetch and
  // write-back of the run, so a cut a few operations earlier can fit as well.
  function automatic int cut_point(trsmarch_model model);
    int match = 0;
    while (match < test_addr.size() && match < model.ops.size() &&
           test_we[match] == model.ops[match].we && test_addr[match] == model.ops[match].addr)
      match++;
    for (int p = match; p >= 0 && p >= match - 4; p--) if (cut_fits(model, p)) return p;
    return -1;
  endfunction

  // Test operations at the RAM of a run cut after op k, then its restore
  task automatic check_test_log(string name, trsmarch_model model, int k);
    if (!cut_fits(model, k)) begin
      fail($sformatf("%s: %0d test operations do not form the run cut after op %0d and its restore",
                     name, test_addr.size(), k));
      for (int i = 0; i < test_addr.size() && i < model.ops.size(); i++) begin
        if (test_we[i] != model.ops[i].we || test_addr[i] != model.ops[i].addr) begin
          $display("  first difference from the run at op %0d: %s %0d, run %s %0d", i,
                   test_we[i] ? "w" : "r", test_addr[i], model.ops[i].we ? "w" : "r",
                   model.ops[i].addr);
          break;
        end
      end
    end
  endtask

  // Test write-backs logged from op k on
  function automatic int writes_from(int k);
    int count = 0;
    for (int i = k; i < test_we.size(); i++) count += test_we[i];
    return count;
  endfunction

  // Take the raw words as true after a mission reset and read each one through the port.
  // Only a clean map returns every raw word unchanged.
  task automatic check_clean_map(string where);
    int errors_before = errors;
    for (int unsigned a = 0; a < DEPTH; a++) begin
      shadow[a] = ram.mem[a];
      known[a] = 1'b1;
      push_read(a);
    end
    wait_directed();
    if (errors != errors_before) fail({where, ": map not clean after the mission reset"});
  endtask

  // True when the test log is a restore, one fetch and write-back per word walking to an end
  // of the memory, then the first run_ops operations of a run
  function automatic bit restore_then_run(trsmarch_model model, int run_ops);
    int words = (test_addr.size() - run_ops) / 2;
    int last;
    if (words <= 0 || test_addr.size() != 2 * words + run_ops) return 1'b0;
    for (int i = 0; i < words; i++) begin
      int a = test_addr[2*i];
      if (test_we[2*i] || !test_we[2*i+1] || test_addr[2*i+1] != a) return 1'b0;
      if (i > 1 && a - test_addr[2*i-2] != test_addr[2*i-2] - test_addr[2*i-4]) return 1'b0;
      if (i > 0 && (a - test_addr[2*i-2]) * (a - test_addr[2*i-2]) != 1) return 1'b0;
    end
    last = test_addr[2*words-1];
    if (last != 0 && last != int'(DEPTH) - 1) return 1'b0;
    for (int i = 0; i < run_ops; i++) begin
      int at = 2 * words + i;
      if (test_we[at] != model.ops[i].we || test_addr[at] != model.ops[i].addr) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Words stored complemented, which only a dirty map leaves
  function automatic int complemented_words();
    int count = 0;
    for (int unsigned a = 0; a < DEPTH; a++) if (known[a] && ram.mem[a] != shadow[a]) count++;
    return count;
  endfunction

  // Test groups
  task automatic test_counts();
    $display("[%0d] counts: fault-free base and extended runs at DEPTH %0d WIDTH %0d", cycle,
             DEPTH, WIDTH);
    clean_run("base run", MODE_BASE, 0, 1);
    clean_run("extended run", MODE_EXTENDED, 0, 1);
  endtask

  task automatic test_interleave();
    $display("[%0d] interleave: mission reads at 50%% during base and extended runs", cycle);
    clean_run("base run with reads", MODE_BASE, 50);
    clean_run("extended run with reads", MODE_EXTENDED, 50);
    clean_run("extended run with 90% reads", MODE_EXTENDED, 90, 1);
  endtask

  // Every element and phase, each after a completed run (DR-1), at 30% mission reads
  task automatic test_abort_matrix();
    string phase_names[4] = '{"read", "fetch", "gap", "write-back"};
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN);
    for (int pass = 0; pass < 2; pass++) begin
    int unsigned reads_pct = (pass == 0) ? 0 : 30;
    $display("[%0d] DR-1 abort matrix: mission write in every element and phase, %0d%% reads",
             cycle, reads_pct);
    for (int e = 0; e < TRS_STEPS; e++) begin
      bit scan2 = trs_step_scan2(e);
      int word = DEPTH / 3 + e;
      int unsigned addr = model.ops[model.op_index(e, word)].addr;
      for (int unsigned ph = 0; ph < (scan2 ? 4 : 1); ph++) begin
        int unsigned k = model.op_index(e, word);
        int unsigned delay = 0;
        int unsigned target = $urandom_range(DEPTH - 1);
        string name = $sformatf("%s %s", TRS_STEP_NAMES[e], phase_names[ph]);
        obm_evt_t ev;
        if (scan2) begin
          int unsigned fetch_k = model.fetch_index(e, word);
          if (ph == 1) k = fetch_k;
          if (ph == 2) k = fetch_k + 1;
          if (ph == 3) begin
            k = fetch_k + 1;
            delay = 1;
          end
          if (ph >= 2) target = addr;
        end
        clean_run({"before ", name}, MODE_EXTENDED, 20);
        abort_case(name, MODE_EXTENDED, k, delay, target, reads_pct, ev);
        if (ev.fail_mask != '0) fail({name, ": fault-free aborted run reports a failure"});
        $display("[%0d]   %s: ABORTED valid %0d cycles after the mission write, %0d words restored",
                 cycle, name, evt_rise_cycle - mission_write_cycle, writes_from(k));
      end
    end
    end
  endtask

  // Hot edge word under saturated reads
  task automatic test_dr2();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned k = model.op_index(1, DEPTH / 2, 0);
    test_op_t restore[$];
    $display("[%0d] DR-2: hot edge word under saturated reads, restore must finish", cycle);
    model.restore_list(model.map_after(k), restore);
    hot_down = restore[0].down;
    abort_ops = k;
    abort_delay = 0;
    abort_addr = 0;
    abort_armed = 1'b1;
    start_run(MODE_BASE);
    while (abort_armed) @(posedge clk);
    traffic = TRAFFIC_HOT_EDGE;
    expect_event(EVT_ABORTED, CAUSE_MISSION_WRITE, e, 40 * DEPTH);
    wait_idle_traffic();
    check_contents("DR-2");
    $display("[%0d]   DR-2: restore finished, %0d test write-backs, %0d mission writes", cycle,
             writes_from(k), mission_writes);
  endtask

  // Mission write to the edge word in the restore gap, at the write-back, and after it
  task automatic test_edge_write();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned elements[3] = '{1, 3, 6};
    for (int unsigned delay = 0; delay < 3; delay++) begin
      $display("[%0d] edge write %0d cycles after a restore fetch", cycle, delay);
      abort_ops = model.op_index(elements[delay], DEPTH / 2, 0);
      abort_delay = 0;
      abort_addr = 1;
      abort_armed = 1'b1;
      edge_delay = delay;
      start_run(MODE_BASE);
      while (abort_armed) @(posedge clk);
      edge_armed = 1'b1;
      expect_event(EVT_ABORTED, CAUSE_MISSION_WRITE, e, 10 * DEPTH);
      if (edge_armed || edge_pending) fail("edge write: never issued");
      check_contents("edge write");
      $display("[%0d]   edge write to word %0d, %0d words restored by write-back", cycle,
               edge_fire_addr, writes_from(abort_ops));
    end
  endtask

  // Mission reset while a restore write-back waits, then a write in the first cycle after
  task automatic test_dr3();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned word;
    word_t value;
    $display("[%0d] DR-3: mission reset in mid-restore, write in the first cycle after", cycle);
    abort_ops = model.op_index(1, DEPTH / 2, 0);
    abort_delay = 0;
    abort_addr = 3;
    abort_armed = 1'b1;
    start_run(MODE_BASE);
    while (abort_armed) @(posedge clk);
    @(negedge clk);
    while (!(dut.map.reorg && dut.test.req_valid && dut.test.req_write)) @(negedge clk);
    word = int'(dut.test.req_addr);
    mission_rst_n <= 1'b0;
    value = random_word();
    directed.push_back('{we: 1'b1, addr: word, data: value, not_before: cycle + 1});
    @(negedge clk);
    mission_rst_n <= 1'b1;
    for (int unsigned a = 0; a < DEPTH; a++) known[a] = 1'b0;
    first_cycle_write = 1'b0;
    @(negedge clk);
    if (!first_cycle_write) fail("DR-3: write not presented in the first cycle after");
    expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 100);
    repeat (20) @(posedge clk);
    if (ram.mem[word] != value) begin
      fail($sformatf("DR-3: word %0d lost the mission write after the reset", word));
    end
    $display("[%0d]   DR-3: write-back to word %0d dropped, mission value kept", cycle, word);
    wait_idle_traffic();
    check_clean_map("DR-3");
    preload();
  endtask

  // Saturated port with forced slots off: the run aborts stalled, a restore parks
  task automatic test_dr4_parked();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned parked_ops;
    int complemented;
    $display("[%0d] DR-4: saturated port, forced slots off, STALL_LIMIT 300", cycle);
    send_cmd(CMD_CONFIG, MODE_BASE, 0, 32, 300);
    traffic = TRAFFIC_SATURATE;
    repeat (5) @(posedge clk);
    start_run(MODE_BASE);
    expect_event(EVT_ABORTED, CAUSE_STALLED, e, 1000);
    $display("[%0d]   DR-4: ABORTED stalled after %0d cycles, %0d test operations", cycle,
             cycle - start_cycle, ops_count);
    wait_idle_traffic();
    check_contents("DR-4");

    $display("[%0d] parked: restore on a permanently busy port parks, START resumes", cycle);
    abort_ops = model.op_index(3, DEPTH / 2, 0);
    abort_delay = 0;
    start_run(MODE_BASE);
    while (ops_count < abort_ops) @(posedge clk);
    traffic = TRAFFIC_SATURATE;
    expect_event(EVT_PARKED, CAUSE_STALLED, e, 2000);
    repeat (50) @(posedge clk);

    // Free the port: a parked tile must not issue, and its memory stays complemented
    wait_idle_traffic();
    parked_ops = ops_count;
    repeat (20) @(negedge clk);
    complemented = complemented_words();
    if (complemented == 0) fail("parked: memory restored at PARKED");
    if (ops_count != parked_ops) fail("parked: test accesses on the idle port after PARKED");
    expect_quiet(10);
    start_run(MODE_BASE);
    expect_event(EVT_DONE, CAUSE_NONE, e);
    if (e.fail) fail("parked: resumed run failed");
    check_counts("parked", model, complemented);
    check_contents("parked");
    $display("[%0d]   parked: START restored %0d words and ran to DONE", cycle, complemented);
    send_cmd(CMD_CONFIG, MODE_BASE, 1, 32, 4096);
  endtask

  // Forced slot, mission reset, new run: slots stay 32 apart
  task automatic test_dr14();
    obm_evt_t e;
    int unsigned slots;
    $display("[%0d] DR-14: forced slot spacing across a mission reset", cycle);
    traffic = TRAFFIC_RANDOM;
    read_pct = 97;
    start_run(MODE_BASE);
    slots = forced_slots;
    while (forced_slots == slots) @(posedge clk);
    traffic = TRAFFIC_OFF;
    mission_reset_pulse(1);
    expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 100);
    preload();
    traffic = TRAFFIC_RANDOM;
    slots = forced_slots;
    start_run(MODE_BASE);
    while (forced_slots == slots) @(posedge clk);
    send_cmd(CMD_ABORT);
    expect_event(EVT_ABORTED, CAUSE_SOFT, e, 20000);
    wait_idle_traffic();
    check_contents("DR-14");
    $display("[%0d]   DR-14: %0d forced slots seen, spacing checked", cycle, forced_slots);
  endtask

  // Abort in mid-signature, then a fault-free run passes
  task automatic test_dr8();
    trsmarch_model model = new(DEPTH, WIDTH, 1);
    obm_evt_t e;
    int cut;
    $display("[%0d] DR-8: abort in mid-signature, then a fault-free run passes", cycle);
    start_run(MODE_EXTENDED);
    while (ops_count < model.op_index(2, DEPTH / 2, 0)) @(posedge clk);
    send_cmd(CMD_ABORT);
    expect_event(EVT_ABORTED, CAUSE_SOFT, e);
    if (e.fail_mask != '0) fail("DR-8: fault-free aborted run reports a failure");
    cut = cut_point(model);
    if (cut < 0) fail("DR-8: test operations are not a cut run and its restore");
    $display("  DR-8: ABORT command to ABORTED valid %0d cycles, run cut after op %0d, %0d words restored",
             evt_rise_cycle - command_cycle, cut, writes_from(cut));
    clean_run("DR-8 next run", MODE_EXTENDED);
  endtask

  // Stuck-at cell: full run mask, and the mask proved before an abort
  task automatic test_fault();
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN);
    obm_evt_t e;
    run_result expected;
    ram_state copy;
    int k;
    fault_t f = '{kind: F_SAF, vword: DEPTH / 4, vbit: 0, aword: -1, abit: 0, avalue: 0,
                  vvalue: 0, sense: 0, on_read: 0};
    f.vvalue = shadow[f.vword][0];
    $display("[%0d] fault: %s", cycle, fault_name(f));
    ram.inject(f);

    // Run the model on a copy of the memory, then the tile
    copy = ram.clone();
    expected = model.execute(copy);
    start_run(MODE_EXTENDED);
    expect_event(EVT_DONE, CAUSE_NONE, e);
    $display("  fault: DONE mask %08b pair %0d, model mask %08b pair %0d", e.fail_mask,
             e.first_pair, expected.fail_mask, expected.first_pair);
    if (e.fail_mask != expected.fail_mask || !e.fail || int'(e.first_pair) != expected.first_pair)
    begin
      fail("fault: DONE does not match the model");
    end
    check_model_contents("fault run", copy);

    // Count only compares whose closing read is well before the abort
    $display("[%0d] fault: a failure proved before an abort is reported in ABORTED", cycle);
    k = model.op_index(3, DEPTH / 2);
    expected = model.execute(ram.clone(), k, k - 4);
    abort_case("fault abort in M2 scan2", MODE_EXTENDED, k, 0, 7, 0, e);
    $display("  fault: ABORTED mask %08b pair %0d, model mask before the abort %08b pair %0d",
             e.fail_mask, e.first_pair, expected.fail_mask, expected.first_pair);
    if (expected.fail_mask == '0) fail("fault: model proves nothing before the abort");
    if (e.fail_mask != expected.fail_mask || !e.fail ||
        int'(e.first_pair) != expected.first_pair) begin
      fail("fault: ABORTED does not carry the failure proved before the abort");
    end
    ram.clear_faults();
    preload();
  endtask

  // START waiting behind a restore after bist reset, then ABORT, and then without ABORT
  task automatic test_bist_reset();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    for (int pass = 0; pass < 3; pass++) begin
      string what = (pass == 0) ? "alone" : (pass == 1) ? "START waiting then ABORT" :
          "START waiting";
      $display("[%0d] bist reset in M2 scan2, %s", cycle, what);
      start_run(MODE_BASE);
      while (ops_count < model.op_index(3, DEPTH / 2, 0)) @(posedge clk);
      traffic = TRAFFIC_RANDOM;
      read_pct = 90;
      // Hold the event port on the first pass so that ABORTED queues behind RESTORING
      if (pass == 0) ready_pct = 0;
      @(negedge clk);
      bist_rst_n <= 1'b0;
      repeat (3) @(negedge clk);
      bist_rst_n <= 1'b1;
      command_cycle = cycle + 1;
      events.delete();
      clear_counts();
      if (pass != 0) begin
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
        $display("  first cycle after bist reset to RESTORING valid: %0d cycles",
                 evt_rise_cycle - command_cycle);
      end
      if (pass == 0) begin
        repeat (20) @(posedge clk);
        send_cmd(CMD_ABORT);
        while (complemented_words() != 0) @(negedge clk);
        repeat (20) @(posedge clk);
        ready_pct = 70;
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
        expect_event(EVT_ABORTED, CAUSE_BIST_RESET, e);
      end else begin
        if (complemented_words() == 0) fail("bist reset: restore finished before the START");
        send_cmd(CMD_START, MODE_BASE);
        if (pass == 1) begin
          repeat (5) @(posedge clk);
          send_cmd(CMD_ABORT);
          expect_event(EVT_ABORTED, CAUSE_SOFT, e);
        end else begin
          expect_event(EVT_DONE, CAUSE_NONE, e);
          if (e.fail) fail("bist reset: run after restore failed");
        end
      end
      if (!restore_then_run(model, pass == 2 ? model.ops.size() : 0))
        fail($sformatf("bist reset: %0d test operations are not a restore and %0d run operations",
                       test_addr.size(), pass == 2 ? model.ops.size() : 0));
      expect_quiet(200);
      wait_idle_traffic();
      check_contents("bist reset");
    end
  endtask

  // ABORT one cycle before, with and after the final read
  task automatic test_abort_race();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned total = model.ops.size();
    for (int d = -1; d <= 1; d++) begin
      bit coincide = 1'b0;
      $display("[%0d] ABORT racing the final read, offset %0d", cycle, d);
      start_run(MODE_BASE);
      @(ops_tracked);
      while (ops_count != total - 2 + d) @(ops_tracked);
      cmd.valid <= 1'b1;
      cmd.cmd <= '0;
      cmd.cmd.op <= CMD_ABORT;
      cmd.cmd.array <= OBM_ARRAY_W'(INDEX);
      @(negedge clk);
      cmd.valid <= 1'b0;
      coincide = dut.leaf.abort && dut.test.grant && dut.u_seq.cur_op_q.final_read;
      if (d == 0 && !coincide) fail("abort race: ABORT did not meet the final read");
      if (d < 0) expect_event(EVT_ABORTED, CAUSE_SOFT, e);
      else expect_event(EVT_DONE, CAUSE_NONE, e);
      expect_quiet(50);
      check_contents("abort race");
    end
  endtask

  // Small cases: ABORT to idle, START under mission reset, mission reset in a run
  task automatic test_small_cases();
    trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN);
    obm_evt_t e;
    $display("[%0d] ABORT to an idle tile is ignored", cycle);
    send_cmd(CMD_ABORT);
    expect_quiet(100);

    $display("[%0d] START under mission reset ends at once", cycle);
    @(negedge clk);
    mission_rst_n <= 1'b0;
    start_run(MODE_BASE);
    expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 20);
    $display("  START to ABORTED valid under mission reset: %0d cycles", evt_rise_cycle - start_cycle);
    @(negedge clk);
    mission_rst_n <= 1'b1;
    preload();

    $display("[%0d] mission reset in M4 scan2", cycle);
    start_run(MODE_EXTENDED);
    while (ops_count < model.op_index(6, DEPTH / 2, 0)) @(posedge clk);
    mission_reset_pulse(2);
    command_cycle = cycle - 1;
    expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 20);
    $display("  first mission reset cycle to ABORTED valid: %0d cycles", evt_rise_cycle - command_cycle);
    expect_quiet(100);
    preload();
    clean_run("run after mission reset", MODE_BASE);
  endtask

  // Report one review case and count it
  task automatic review_result(string name, int errors_before);
    if (errors == errors_before) begin
      review_passed++;
      $display("[%0d]   %s passed", cycle, name);
    end else begin
      review_failed++;
      $display("[%0d]   %s FAILED with %0d errors", cycle, name, errors - errors_before);
    end
  endtask

  task automatic push_write(int unsigned addr, longint unsigned not_before);
    directed.push_back('{we: 1'b1, addr: addr, data: random_word(), not_before: not_before});
  endtask

  task automatic push_read(int unsigned addr);
    directed.push_back('{we: 1'b0, addr: addr, data: '0, not_before: 0});
  endtask

  // Mission writes to word 0 right behind an abort, or in the last cycle of a restore
  task automatic test_dr20();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    string names[4] = '{"M1 scan1", "M3", "restore ending at B = 0",
                        "restore ending at B = DEPTH"};
    int unsigned elements[4] = '{0, 4, 1, 3};
    $display("[%0d] DR-20: mission writes to word 0 while the map is clean after an abort", cycle);
    for (int c = 0; c < 4; c++) begin
      int errors_before = errors;
      int unsigned hits_before;
      int unsigned last_word = (c == 2) ? 0 : DEPTH - 1;
      obm_evt_t e;
      traffic = TRAFFIC_OFF;
      abort_ops = model.op_index(elements[c], DEPTH / 2, 0);
      abort_delay = 0;
      abort_addr = DEPTH / 4;
      abort_armed = 1'b1;
      hits_before = clean_reorg_writes;
      start_run(MODE_BASE);
      if (c < 2) begin
        // Queue the writes behind the abort write, which is accepted in this cycle
        while (abort_armed) @(posedge clk);
        for (int i = 0; i < 4; i++) push_write(0, 0);
      end else begin
        // Time the first write for the cycle after the last restore write-back
        longint unsigned limit = cycle + 10 * DEPTH;
        @(negedge clk);
        while (!(dut.map.reorg && dut.test.req_valid && dut.test.req_write &&
                 int'(dut.test.req_addr) == last_word && dut.test.req_down == (c == 2)) &&
               cycle < limit)
          @(negedge clk);
        if (cycle >= limit) fail($sformatf("DR-20 %s: last restore write-back not seen", names[c]));
        for (int i = 0; i < 4; i++) push_write(0, cycle + 1);
      end
      expect_event(EVT_ABORTED, CAUSE_MISSION_WRITE, e, 10 * DEPTH);
      while (directed.size() != 0 || m_req) @(posedge clk);
      push_read(0);
      wait_directed();
      if (e.fail_mask != '0) fail($sformatf("DR-20 %s: fault-free aborted run failed", names[c]));

      // Check four writes to word 0 in consecutive cycles
      if (write_addrs.size() != 5) begin
        fail($sformatf("DR-20 %s: %0d mission writes, expected 5", names[c],
                       write_addrs.size()));
      end else begin
        for (int i = 1; i < 5; i++) begin
          if (write_addrs[i] != 0)
            fail($sformatf("DR-20 %s: write %0d not to word 0", names[c], i));
          if (write_cycles[i] != write_cycles[i-1] + 1 && (c < 2 || i > 1))
            fail($sformatf("DR-20 %s: write %0d not in the next cycle", names[c], i));
        end
      end
      if (c >= 2 && clean_reorg_writes == hits_before)
        fail($sformatf("DR-20 %s: no write met the last restore cycle", names[c]));
      if (ram.mem[0] != shadow[0])
        fail($sformatf("DR-20 %s: word 0 holds %h, last written %h", names[c], ram.mem[0],
                       shadow[0]));
      check_contents({"DR-20 ", names[c]});
      expect_quiet(20);
      review_result({"DR-20 ", names[c]}, errors_before);
    end
  endtask

  // Edge write while the restore fetch waits behind saturated reads
  task automatic test_dr21();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int errors_before = errors;
    int unsigned refused_before = wb_refused_count;
    int unsigned edge_write_addr = DEPTH - 1;
    bit edge_seen = 1'b0;
    bit fetch_waiting = 1'b0;
    bit edge_moved = 1'b0;
    int unsigned reads_after = 0;
    int unsigned next_addr = 0;
    int unsigned follow_addr = 0;
    bit next_fetch = 1'b0;
    bit next_down = 1'b0;
    $display("[%0d] DR-21: edge write while the restore fetch of word %0d waits", cycle,
             DEPTH - 1);
    traffic = TRAFFIC_OFF;
    abort_ops = model.op_index(2, DEPTH / 2, 0);
    abort_delay = 0;
    abort_addr = DEPTH / 4;
    abort_armed = 1'b1;
    start_run(MODE_BASE);

    // Queue six reads, the edge write, two reads, then idle
    while (abort_armed) @(posedge clk);
    for (int i = 0; i < 6; i++) push_read($urandom_range(DEPTH - 1));
    push_write(edge_write_addr, 0);
    push_read($urandom_range(DEPTH - 1));
    push_read(edge_write_addr);

    // Find the edge write and the first grant after it
    for (int i = 0; i < 100 && !edge_seen; i++) begin
      @(posedge clk);
      if (m_req && m_ready && m_we) begin
        edge_seen = 1'b1;
        fetch_waiting = dut.map.reorg && dut.test.req_valid && !dut.test.req_write &&
            !dut.test.grant && int'(dut.test.req_addr) == edge_write_addr && dut.test.req_down;
        edge_moved = dut.map.dirty && dut.map.edge_down &&
            int'(dut.map.edge_addr) == edge_write_addr;
      end else if (dut.test.grant && dut.map.reorg) begin
        fail("DR-21: restore fetch granted before the edge write");
        break;
      end
    end
    if (!edge_seen) fail("DR-21: edge write not accepted");
    for (int i = 0; i < 100 && edge_seen; i++) begin
      @(posedge clk);
      if (i == 0) follow_addr = int'(dut.test.req_addr);
      if (dut.test.grant) begin
        next_addr = int'(dut.test.req_addr);
        next_fetch = !dut.test.req_write && dut.test.req_tag.fetch;
        next_down = dut.test.req_down;
        break;
      end
      if (m_req && m_ready && !m_we) reads_after++;
    end
    $display("[%0d]   DR-21: fetch waiting %0d at the edge write, at word %0d in the next cycle, %0d reads, granted at word %0d",
             cycle, fetch_waiting, follow_addr, reads_after, next_addr);
    if (!fetch_waiting) fail("DR-21: restore fetch of the last word was not waiting");
    if (!edge_moved) fail("DR-21: edge write met a map whose edge was not the last word");
    if (reads_after != 2) fail($sformatf("DR-21: %0d reads after the edge write", reads_after));
    if (follow_addr != DEPTH - 2)
      fail($sformatf("DR-21: fetch at word %0d in the cycle after the edge write", follow_addr));
    if (!next_fetch || next_addr != DEPTH - 2 || !next_down)
      fail($sformatf("DR-21: next grant fetch %0d word %0d down %0d, expected a fetch of %0d",
                     next_fetch, next_addr, next_down, DEPTH - 2));

    expect_event(EVT_ABORTED, CAUSE_MISSION_WRITE, e, 10 * DEPTH);
    wait_directed();
    if (wb_refused_count != refused_before)
      fail($sformatf("DR-21: %0d write-backs refused", wb_refused_count - refused_before));
    if (writes_from(abort_ops) != DEPTH - 1)
      fail($sformatf("DR-21: %0d restore write-backs, expected %0d", writes_from(abort_ops),
                     DEPTH - 1));
    check_contents("DR-21");
    expect_quiet(20);
    review_result("DR-21 fetch follows the edge", errors_before);
  endtask

  // Mission reset cuts the restore after a bist reset: one terminal event, then a run
  task automatic test_dr22();
    trsmarch_model model = new(DEPTH, WIDTH, 0);
    string names[2] = '{"reset after RESTORING was taken", "reset while RESTORING waits"};
    $display("[%0d] DR-22: bist reset in M1 scan2, then a mission reset during the restore", cycle);
    for (int c = 0; c < 2; c++) begin
      int errors_before = errors;
      obm_evt_t e;
      traffic = TRAFFIC_OFF;
      start_run(MODE_BASE);
      while (ops_count < model.op_index(1, DEPTH / 2, 0)) @(posedge clk);
      if (c == 1) ready_pct = 0;
      @(negedge clk);
      bist_rst_n <= 1'b0;
      repeat (3) @(negedge clk);
      bist_rst_n <= 1'b1;
      events.delete();
      clear_counts();

      if (c == 0) begin
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
      end else begin
        while (!evt.valid) @(posedge clk);
        if (evt.evt.kind != EVT_RESTORING) fail("DR-22: first event is not RESTORING");
      end
      if (complemented_words() == 0) fail("DR-22: restore already finished at the mission reset");
      mission_reset_pulse(1);
      if (c == 1) begin
        repeat (10) @(posedge clk);
        ready_pct = 70;
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
      end
      expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 100);
      if (e.fail_mask != '0) fail("DR-22: ABORTED carries a fail mask without a run");
      expect_quiet(200);
      check_clean_map("DR-22");

      // Run a START to DONE after the terminal event
      preload();
      clean_run({"DR-22 run after ", names[c]}, MODE_BASE);
      expect_quiet(20);
      review_result({"DR-22 ", names[c]}, errors_before);
    end
  endtask

  // Random runs under mixed mission traffic, soft aborts and mission resets
  task automatic test_random(int unsigned iterations);
    int unsigned outcomes[4] = '{0, 0, 0, 0};
    $display("[%0d] random: %0d runs under mixed traffic", cycle, iterations);
    for (int unsigned i = 0; i < iterations; i++) begin
      obm_mode_e mode = obm_mode_e'($urandom_range(1));
      trsmarch_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
      int unsigned action = $urandom_range(9);
      obm_evt_t e;
      traffic = TRAFFIC_RANDOM;
      read_pct = $urandom_range(4) * 20;
      write_permille = ($urandom_range(2) == 0) ? 0 : $urandom_range(3);
      start_run(mode);
      if (action < 2) begin
        repeat ($urandom_range(20 * DEPTH)) @(posedge clk);
        if (events.size() == 0) send_cmd(CMD_ABORT);
      end else if (action == 2) begin
        repeat ($urandom_range(20 * DEPTH)) @(posedge clk);
        if (events.size() == 0) mission_reset_pulse($urandom_range(1, 3));
      end
      while (events.size() == 0) @(posedge clk);
      e = events[0];
      expect_event(e.kind, e.cause, e);
      write_permille = 0;
      wait_idle_traffic();
      if (e.kind == EVT_DONE) begin
        if (e.fail) fail("random: fault-free run failed");
        check_counts("random run", model);
      end else if (e.kind != EVT_ABORTED) begin
        fail($sformatf("random: unexpected %s", e.kind.name()));
      end
      outcomes[e.kind]++;
      expect_quiet(20);
      check_contents("random");
      for (int unsigned a = 0; a < DEPTH; a++) begin
        if (!known[a]) begin
          preload();
          break;
        end
      end
    end
    $display("[%0d]   random: %0d DONE, %0d ABORTED", cycle, outcomes[EVT_DONE],
             outcomes[EVT_ABORTED]);
  endtask

  // Sequence
  initial begin
    string group;
    int unsigned seed;
    int ram_index;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    bist_rst_n = 1'b0;
    mission_rst_n = 1'b0;
    m_req = 1'b0;
    m_we = 1'b0;
    m_addr = '0;
    m_wdata = '0;
    cmd.valid = 1'b0;
    cmd.cmd = '0;
    evt.ready = 1'b1;
    repeat (5) @(negedge clk);

    // Take the RAM model that the tile's memory registered
    if (rams.num() != 1) $fatal(1, "TEST FAILED: %0d RAM models registered", rams.num());
    void'(rams.first(ram_index));
    ram = rams[ram_index];
    ram.log_on = 1'b1;
    bist_rst_n = 1'b1;
    mission_rst_n = 1'b1;
    preload();
    monitor_on = 1'b1;
    ready_pct = 70;
    repeat (5) @(negedge clk);
    $display("[%0d] tile DEPTH %0d WIDTH %0d EXTENDED_EN %0d FORCED_SLOT_EN %0d", cycle, DEPTH,
             WIDTH, EXTENDED_EN, FORCED_SLOT_EN);

    test_counts();
    if (DIRECTED) begin
      test_interleave();
      test_abort_matrix();
      test_dr2();
      test_edge_write();
      test_dr3();
      test_dr4_parked();
      test_dr8();
      test_dr14();
      test_fault();
      test_bist_reset();
      test_abort_race();
      test_small_cases();
      test_dr20();
      test_dr21();
      test_dr22();
      test_random(40);
    end

    expect_quiet(100);
    errors += ram_errors;
    if (errors == 0)
      $display("TEST PASSED: tile DEPTH %0d WIDTH %0d, review cases %0d passed, %0d cycles",
               DEPTH, WIDTH, review_passed, cycle);
    else $display("TEST FAILED: %0d errors, review cases %0d passed %0d failed", errors,
                  review_passed, review_failed);
    $finish;
  end

endmodule
