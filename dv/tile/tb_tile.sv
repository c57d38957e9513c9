// Tile testbench

module tb_tile
  import obm_pkg::*;
  import tb_tile_pkg::*;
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
  int unsigned ops_count = 0;
  int unsigned ram_reads = 0;
  int unsigned ram_writes = 0;
  int unsigned mission_reads = 0;
  int unsigned mission_writes = 0;
  int unsigned hot_phase = 0;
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
  int unsigned reorg_addr[$];
  bit reorg_down[$];
  bit ignore_bit_en = 1'b0;
  int unsigned ignore_addr = 0;
  int unsigned ignore_bit = 0;
  longint unsigned write_cycles[$];
  int unsigned write_addrs[$];
  int unsigned clean_reorg_writes = 0;
  int unsigned wb_refused_count = 0;
  int unsigned review_passed = 0;
  int unsigned review_failed = 0;

  function automatic word_t mask_w();
    return (WIDTH == MAXW) ? '1 : ((word_t'(1) << WIDTH) - 1);
  endfunction

  function automatic word_t random_word();
    word_t w;
    for (int i = 0; i < MAXW; i += 32) w[i+:32] = $urandom;
    return w & mask_w();
  endfunction

  // Fail and report
  task automatic fail(string msg);
    errors++;
    $display("[%0d] ERROR: %s", cycle, msg);
  endtask

  // Mission driver
  always @(negedge clk) begin
    mission_op_t op;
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
            if (hot_phase % 8 == 7 && dut.map.dirty) begin
              m_we <= 1'b1;
              m_addr <= dut.map.edge_addr;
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

  // Monitor: mission data, RAM pin counts, events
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

    if (dut.ram_ce) begin
      if (dut.ram_we) ram_writes++;
      else ram_reads++;
    end
    if (dut.map.wb_refused) wb_refused_count++;
    if (dut.test.grant) begin
      if (ops_count == 0) first_access_cycle = cycle;
      ops_count++;
      if (dut.map.reorg && dut.test.req_write) begin
        reorg_addr.push_back(int'(dut.test.req_addr));
        reorg_down.push_back(dut.test.req_down);
      end
      if (dut.u_seq.cur_op_q.final_read && !dut.map.reorg) final_read_cycle = cycle;
      if (edge_armed && dut.map.reorg && !dut.test.req_write) begin
        edge_fire_cycle = cycle + edge_delay;
        edge_fire_addr = int'(dut.test.req_addr);
        edge_armed = 1'b0;
        edge_pending = 1'b1;
      end
    end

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
    ram_reads = 0;
    ram_writes = 0;
    mission_reads = 0;
    mission_writes = 0;
    reorg_addr.delete();
    reorg_down.delete();
    write_cycles.delete();
    write_addrs.delete();
  endtask

  task automatic start_run(obm_mode_e mode);
    clear_counts();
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

  // Memory contents against the shadow, only valid with a clean map
  task automatic check_contents(string where);
    int bad = 0;
    if (dut.map.dirty) fail({where, ": map still dirty"});
    for (int unsigned a = 0; a < DEPTH; a++) begin
      word_t raw = word_t'(dut.u_ram.mem[a]);
      word_t exp = shadow[a];
      if (ignore_bit_en && a == ignore_addr) begin
        raw[ignore_bit] = 1'b0;
        exp[ignore_bit] = 1'b0;
      end
      if (known[a] && raw != exp) begin
        if (bad < 4) fail($sformatf("%s: word %0d holds %h, expected %h", where, a, raw, exp));
        bad++;
      end
    end
  endtask

  task automatic preload();
    for (int unsigned a = 0; a < DEPTH; a++) begin
      word_t w = random_word();
      dut.u_ram.mem[a] = WIDTH'(w);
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
  task automatic check_counts(string name, trs_model model, int unsigned restored = 0);
    int unsigned test_reads = ram_reads - mission_reads - restored;
    int unsigned test_writes = ram_writes - mission_writes - restored;
    $display("  %s: test reads %0d (model %0d), test writes %0d (model %0d)", name, test_reads,
             model.reads(), test_writes, model.writes());
    if (test_reads != model.reads() || test_writes != model.writes()) begin
      fail({name, ": access counts differ from the model"});
    end
  endtask

  // One fault-free run with optional mission reads
  task automatic clean_run(string name, obm_mode_e mode, int unsigned reads_pct = 0,
                           bit print_timing = 0);
    trs_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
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
    if (e.fail || e.fail_mask != '0) fail({name, ": fault-free run failed"});
    check_counts(name, model);
    check_contents(name);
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
                            int unsigned addr, int expect_dir, int unsigned reads_pct,
                            output obm_evt_t e);
    trs_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
    int unsigned complemented = 0;
    bit pol[] = new[DEPTH];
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

    // Count the words the run left complemented
    for (int unsigned j = 0; j < k && j < model.ops.size(); j++) begin
      if (model.ops[j].write) pol[model.ops[j].addr] = !pol[model.ops[j].addr];
    end
    foreach (pol[a]) complemented += pol[a];
    if (reorg_addr.size() != complemented) begin
      fail($sformatf("%s: %0d restore write-backs, %0d words complemented", name,
                     reorg_addr.size(), complemented));
    end
    for (int i = 0; i < reorg_addr.size(); i++) begin
      bit down = (expect_dir < 0);
      if (expect_dir == 0) fail({name, ": restore where none was expected"});
      if (reorg_down[i] != down) fail({name, ": restore in the wrong direction"});
      if (i > 0 && reorg_addr[i] != (down ? reorg_addr[i-1] - 1 : reorg_addr[i-1] + 1)) begin
        fail({name, ": restore skipped a word"});
      end
    end
    check_contents(name);
  endtask

  // Op index of word i of element e at a given operation within the word
  function automatic int unsigned op_index(trs_model model, int unsigned e, int unsigned i,
                                           int unsigned slot);
    bit scan2 = (e == 1 || e == 3 || e == 6 || e == 8);
    int unsigned per_word = !scan2 ? 1 : (model.extended ? 3 : 2);
    return model.element_start[e] + i * per_word + slot;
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
    string names[10] = '{"M1 scan1", "M1 scan2", "M2 scan1", "M2 scan2", "M3", "M4 scan1",
                         "M4 scan2", "M5 scan1", "M5 scan2", "M6"};
    int dirs[10] = '{0, -1, -1, 1, 0, 0, 1, 1, -1, 0};
    string phase_names[4] = '{"read", "fetch", "gap", "write-back"};
    trs_model model = new(DEPTH, WIDTH, EXTENDED_EN);
    for (int pass = 0; pass < 2; pass++) begin
    int unsigned reads_pct = (pass == 0) ? 0 : 30;
    $display("[%0d] DR-1 abort matrix: mission write in every element and phase, %0d%% reads",
             cycle, reads_pct);
    for (int unsigned e = 0; e < 10; e++) begin
      bit scan2 = (e == 1 || e == 3 || e == 6 || e == 8);
      int unsigned word = DEPTH / 3 + e;
      int unsigned addr = (e >= 5) ? DEPTH - 1 - word : word;
      for (int unsigned ph = 0; ph < (scan2 ? 4 : 1); ph++) begin
        int unsigned k = op_index(model, e, word, 0);
        int unsigned delay = 0;
        int unsigned target = $urandom_range(DEPTH - 1);
        string name = $sformatf("%s %s", names[e], phase_names[ph]);
        obm_evt_t ev;
        if (scan2) begin
          int unsigned fetch_k = op_index(model, e, word, EXTENDED_EN ? 1 : 0);
          if (ph == 1) k = fetch_k;
          if (ph == 2) k = fetch_k + 1;
          if (ph == 3) begin
            k = fetch_k + 1;
            delay = 1;
          end
          if (ph >= 2) target = addr;
        end
        clean_run({"before ", name}, MODE_EXTENDED, 20);
        abort_case(name, MODE_EXTENDED, k, delay, target, dirs[e], reads_pct, ev);
        if (ev.fail_mask != '0) fail({name, ": fault-free aborted run reports a failure"});
        $display("[%0d]   %s: ABORTED valid %0d cycles after the mission write, %0d words restored",
                 cycle, name, evt_rise_cycle - mission_write_cycle, reorg_addr.size());
      end
    end
    end
  endtask

  // Hot edge word under saturated reads
  task automatic test_dr2();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned k = op_index(model, 1, DEPTH / 2, 0);
    $display("[%0d] DR-2: hot edge word under saturated reads, restore must finish", cycle);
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
             reorg_addr.size(), mission_writes);
  endtask

  // Mission write to the edge word in the restore gap, at the write-back, and after it
  task automatic test_edge_write();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned elements[3] = '{1, 3, 6};
    for (int unsigned delay = 0; delay < 3; delay++) begin
      $display("[%0d] edge write %0d cycles after a restore fetch", cycle, delay);
      abort_ops = op_index(model, elements[delay], DEPTH / 2, 0);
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
               edge_fire_addr, reorg_addr.size());
    end
  endtask

  // Mission reset while a restore write-back waits, then a write in the first cycle after
  task automatic test_dr3();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned word;
    word_t value;
    $display("[%0d] DR-3: mission reset in mid-restore, write in the first cycle after", cycle);
    abort_ops = op_index(model, 1, DEPTH / 2, 0);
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
    if (word_t'(dut.u_ram.mem[word]) != value) begin
      fail($sformatf("DR-3: word %0d lost the mission write after the reset", word));
    end
    if (dut.map.dirty) fail("DR-3: map dirty after mission reset");
    $display("[%0d]   DR-3: write-back to word %0d dropped, mission value kept", cycle, word);
    wait_idle_traffic();
    preload();
  endtask

  // Saturated port with forced slots off: the run aborts stalled, a restore parks
  task automatic test_dr4_parked();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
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
    abort_ops = op_index(model, 3, DEPTH / 2, 0);
    abort_delay = 0;
    start_run(MODE_BASE);
    while (ops_count < abort_ops) @(posedge clk);
    traffic = TRAFFIC_SATURATE;
    expect_event(EVT_PARKED, CAUSE_STALLED, e, 2000);
    repeat (50) @(posedge clk);
    if (!dut.map.dirty) fail("parked: map clean after PARKED");
    if (dut.test.req_valid) fail("parked: still issuing after PARKED");
    expect_quiet(10);
    wait_idle_traffic();
    start_run(MODE_BASE);
    expect_event(EVT_DONE, CAUSE_NONE, e);
    if (e.fail) fail("parked: resumed run failed");
    check_counts("parked", model, reorg_addr.size());
    check_contents("parked");
    $display("[%0d]   parked: START restored %0d words and ran to DONE", cycle,
             reorg_addr.size());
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
    trs_model model = new(DEPTH, WIDTH, 1);
    obm_evt_t e;
    $display("[%0d] DR-8: abort in mid-signature, then a fault-free run passes", cycle);
    start_run(MODE_EXTENDED);
    while (ops_count < op_index(model, 2, DEPTH / 2, 0)) @(posedge clk);
    send_cmd(CMD_ABORT);
    expect_event(EVT_ABORTED, CAUSE_SOFT, e);
    if (e.fail_mask != '0) fail("DR-8: fault-free aborted run reports a failure");
    $display("  DR-8: ABORT command to ABORTED valid %0d cycles, %0d words restored",
             evt_rise_cycle - command_cycle, reorg_addr.size());
    clean_run("DR-8 next run", MODE_EXTENDED);
  endtask

  // Stuck-at cell: full run mask, and the mask proved before an abort
  task automatic test_fault();
    trs_model model = new(DEPTH, WIDTH, EXTENDED_EN);
    obm_evt_t e;
    obm_fail_mask_t expect_mask;
    int unsigned first;
    int unsigned k;
    word_t mem[] = new[DEPTH];
    int unsigned fault_addr = DEPTH / 4;
    bit value = shadow[fault_addr][0];
    $display("[%0d] fault: stuck-at-%0d cell at word %0d bit 0", cycle, value, fault_addr);
    dut.u_ram.fault_en = 1'b1;
    dut.u_ram.fault_addr = fault_addr;
    dut.u_ram.fault_bit = 0;
    dut.u_ram.fault_value = value;
    model.fault_en = 1;
    model.fault_addr = fault_addr;
    model.fault_bit = 0;
    model.fault_value = value;
    ignore_bit_en = 1'b1;
    ignore_addr = fault_addr;
    ignore_bit = 0;

    foreach (mem[a]) mem[a] = shadow[a];
    expect_mask = model.run(mem, model.ops.size(), model.ops.size(), first);
    start_run(MODE_EXTENDED);
    expect_event(EVT_DONE, CAUSE_NONE, e);
    $display("  fault: DONE mask %08b pair %0d, model mask %08b pair %0d", e.fail_mask,
             e.first_pair, expect_mask, first);
    if (e.fail_mask != expect_mask || !e.fail || int'(e.first_pair) != first) begin
      fail("fault: DONE does not match the model");
    end

    $display("[%0d] fault: a failure proved before an abort is reported in ABORTED", cycle);
    k = op_index(model, 3, DEPTH / 2, 0);
    foreach (mem[a]) mem[a] = shadow[a];
    expect_mask = model.run(mem, k, k - 4, first);
    abort_case("fault abort in M2 scan2", MODE_EXTENDED, k, 0, 7, 1, 0, e);
    $display("  fault: ABORTED mask %08b pair %0d, model mask before the abort %08b pair %0d",
             e.fail_mask, e.first_pair, expect_mask, first);
    if (expect_mask == '0) fail("fault: model proves nothing before the abort");
    if (e.fail_mask != expect_mask || !e.fail || int'(e.first_pair) != first) begin
      fail("fault: ABORTED does not carry the failure proved before the abort");
    end
    dut.u_ram.fault_en = 1'b0;
    ignore_bit_en = 1'b0;
    preload();
  endtask

  // START waiting behind a restore after bist reset, then ABORT, and then without ABORT
  task automatic test_bist_reset();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    for (int pass = 0; pass < 3; pass++) begin
      string what = (pass == 0) ? "alone" : (pass == 1) ? "START waiting then ABORT" :
          "START waiting";
      $display("[%0d] bist reset in M2 scan2, %s", cycle, what);
      start_run(MODE_BASE);
      while (ops_count < op_index(model, 3, DEPTH / 2, 0)) @(posedge clk);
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
        while (dut.map.dirty) @(posedge clk);
        repeat (20) @(posedge clk);
        ready_pct = 70;
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
        expect_event(EVT_ABORTED, CAUSE_BIST_RESET, e);
      end else begin
        send_cmd(CMD_START, MODE_BASE);
        @(negedge clk);
        if (!dut.u_seq.start_wait_q) fail("bist reset: START did not wait behind the restore");
        if (pass == 1) begin
          repeat (5) @(posedge clk);
          send_cmd(CMD_ABORT);
          expect_event(EVT_ABORTED, CAUSE_SOFT, e);
        end else begin
          expect_event(EVT_DONE, CAUSE_NONE, e);
          if (e.fail) fail("bist reset: run after restore failed");
        end
      end
      if (reorg_addr.size() == 0) fail("bist reset: nothing restored");
      expect_quiet(200);
      wait_idle_traffic();
      check_contents("bist reset");
    end
  endtask

  // ABORT one cycle before, with and after the final read
  task automatic test_abort_race();
    trs_model model = new(DEPTH, WIDTH, 0);
    obm_evt_t e;
    int unsigned total = model.ops.size();
    for (int d = -1; d <= 1; d++) begin
      bit coincide = 1'b0;
      $display("[%0d] ABORT racing the final read, offset %0d", cycle, d);
      start_run(MODE_BASE);
      @(negedge clk);
      while (ops_count != total - 2 + d) @(negedge clk);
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
    trs_model model = new(DEPTH, WIDTH, EXTENDED_EN);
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
    while (ops_count < op_index(model, 6, DEPTH / 2, 0)) @(posedge clk);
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
    trs_model model = new(DEPTH, WIDTH, 0);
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
      abort_ops = op_index(model, elements[c], DEPTH / 2, 0);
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
      if (word_t'(dut.u_ram.mem[0]) != shadow[0])
        fail($sformatf("DR-20 %s: word 0 holds %h, last written %h", names[c],
                       dut.u_ram.mem[0], shadow[0]));
      check_contents({"DR-20 ", names[c]});
      expect_quiet(20);
      review_result({"DR-20 ", names[c]}, errors_before);
    end
  endtask

  // Edge write while the restore fetch waits behind saturated reads
  task automatic test_dr21();
    trs_model model = new(DEPTH, WIDTH, 0);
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
    abort_ops = op_index(model, 2, DEPTH / 2, 0);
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
    if (reorg_addr.size() != DEPTH - 1)
      fail($sformatf("DR-21: %0d restore write-backs, expected %0d", reorg_addr.size(),
                     DEPTH - 1));
    check_contents("DR-21");
    expect_quiet(20);
    review_result("DR-21 fetch follows the edge", errors_before);
  endtask

  // Mission reset cuts the restore after a bist reset: one terminal event, then a run
  task automatic test_dr22();
    trs_model model = new(DEPTH, WIDTH, 0);
    string names[2] = '{"reset after RESTORING was taken", "reset while RESTORING waits"};
    $display("[%0d] DR-22: bist reset in M1 scan2, then a mission reset during the restore", cycle);
    for (int c = 0; c < 2; c++) begin
      int errors_before = errors;
      obm_evt_t e;
      traffic = TRAFFIC_OFF;
      start_run(MODE_BASE);
      while (ops_count < op_index(model, 1, DEPTH / 2, 0)) @(posedge clk);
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
      if (!dut.map.dirty) fail("DR-22: restore already finished at the mission reset");
      mission_reset_pulse(1);
      if (c == 1) begin
        repeat (10) @(posedge clk);
        ready_pct = 70;
        expect_event(EVT_RESTORING, CAUSE_BIST_RESET, e, 100);
      end
      expect_event(EVT_ABORTED, CAUSE_MISSION_RESET, e, 100);
      if (e.fail_mask != '0) fail("DR-22: ABORTED carries a fail mask without a run");
      expect_quiet(200);
      if (dut.map.dirty) fail("DR-22: map dirty after the mission reset");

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
      trs_model model = new(DEPTH, WIDTH, EXTENDED_EN && mode == MODE_EXTENDED);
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
    if (errors == 0)
      $display("TEST PASSED: tile DEPTH %0d WIDTH %0d, review cases %0d passed, %0d cycles",
               DEPTH, WIDTH, review_passed, cycle);
    else $display("TEST FAILED: %0d errors, review cases %0d passed %0d failed", errors,
                  review_passed, review_failed);
    $finish;
  end

endmodule
