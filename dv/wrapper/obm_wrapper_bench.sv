// Array wrapper bench for one geometry

module obm_wrapper_bench
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter int unsigned SEED = 1,
    parameter string NAME = "bench",
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  bit clk,
    output bit done,
    output bit failed,
    output int unsigned review_passed,
    output int unsigned review_failed
);

  typedef logic [WIDTH-1:0] word_t;

  typedef enum int {
    M_OFF,
    M_IDLE,
    M_RANDOM,
    M_QUEUE,
    M_SAT
  } mission_mode_e;

  typedef enum int {
    T_OFF,
    T_IDLE,
    T_READS,
    T_RUN,
    T_REORG
  } test_mode_e;

  typedef enum int {
    W_READ,
    W_EXT,
    W_FETCH,
    W_GAP,
    W_WB
  } word_step_e;

  typedef enum int {
    K_NONE,
    K_DIR,
    K_EARLY,
    K_NOFETCH,
    K_ADDR,
    K_OFFEDGE
  } illegal_e;

  localparam int unsigned NUM_KINDS = 6;
  localparam int unsigned NUM_ELEMENTS = 10;
  localparam int unsigned FULL_CHECK_EVERY = 8;

  typedef struct {
    bit          we;
    int          addr;
    word_t       wdata;
    int unsigned arrival;
    bit          release_access;
  } mission_op_t;

  // Driven inputs and their next-cycle values
  bit rst_n = 1'b0;
  bit m_req = 1'b0;
  bit m_we = 1'b0;
  logic [AW-1:0] m_addr = '0;
  word_t m_wdata = '0;
  bit t_valid = 1'b0;
  bit t_write = 1'b0;
  bit t_down = 1'b0;
  logic [AW-1:0] t_addr = '0;
  obm_tag_t t_tag = '0;
  bit reorg = 1'b0;
  bit drop = 1'b0;
  bit force_en = 1'b1;
  logic [OBM_FORCE_WAIT_W-1:0] force_wait = OBM_FORCE_WAIT_RESET;

  bit nx_rst_n = 1'b0;
  bit nx_req = 1'b0;
  bit nx_we = 1'b0;
  int nx_addr = 0;
  word_t nx_wdata = '0;
  bit nx_valid = 1'b0;
  bit nx_write = 1'b0;
  bit nx_down = 1'b0;
  int nx_taddr = 0;
  obm_tag_t nx_tag = '0;
  bit nx_reorg = 1'b0;
  bit nx_drop = 1'b0;
  bit nx_force_en = 1'b1;
  logic [OBM_FORCE_WAIT_W-1:0] nx_force_wait = OBM_FORCE_WAIT_RESET;

  always @(posedge clk) begin
    rst_n <= nx_rst_n;
    m_req <= nx_req;
    m_we <= nx_we;
    m_addr <= AW'(nx_addr);
    m_wdata <= nx_wdata;
    t_valid <= nx_valid;
    t_write <= nx_write;
    t_down <= nx_down;
    t_addr <= AW'(nx_taddr);
    t_tag <= nx_tag;
    reorg <= nx_reorg;
    drop <= nx_drop;
    force_en <= nx_force_en;
    force_wait <= nx_force_wait;
  end

  // Unit under test
  obm_test_if #(
      .AW(AW),
      .W (WIDTH)
  ) test_if ();
  obm_map_if #(.AW(AW)) map_if ();
  obm_tile_cfg_if cfg_if ();

  logic m_ready;
  logic m_rvalid;
  word_t m_rdata;
  logic ram_ce;
  logic ram_we;
  logic [AW-1:0] ram_addr;
  word_t ram_wdata;
  word_t ram_rdata;

  assign test_if.req_valid = t_valid;
  assign test_if.req_write = t_write;
  assign test_if.req_addr = t_addr;
  assign test_if.req_down = t_down;
  assign test_if.req_tag = t_tag;
  assign map_if.reorg = reorg;
  assign map_if.drop = drop;
  assign cfg_if.force_en = force_en;
  assign cfg_if.force_wait = force_wait;
  assign cfg_if.stall_limit = '0;

  obm_wrapper #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .FORCED_SLOT_EN(FORCED_SLOT_EN)
  ) u_wrapper (
      .clk_i(clk),
      .mission_rst_ni(rst_n),
      .m_req_i(m_req),
      .m_we_i(m_we),
      .m_addr_i(m_addr),
      .m_wdata_i(m_wdata),
      .m_ready_o(m_ready),
      .m_rdata_o(m_rdata),
      .m_rvalid_o(m_rvalid),
      .test(test_if.wrap),
      .map(map_if.wrap),
      .cfg(cfg_if.wrap),
      .ram_ce_o(ram_ce),
      .ram_we_o(ram_we),
      .ram_addr_o(ram_addr),
      .ram_wdata_o(ram_wdata),
      .ram_rdata_i(ram_rdata)
  );

  obm_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i(clk),
      .ce_i(ram_ce),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Random numbers, own generator per bench
  obm_tb_pkg::obm_tb_prng rng = new(SEED);

  function automatic word_t rand_word();
    return word_t'(rng.word(WIDTH));
  endfunction

  // Errors and progress
  int errors = 0;
  int unsigned now = 0;

  function automatic void error(string msg);
    errors++;
    if (errors <= 20) $display("[%s] ERROR cycle %0d: %s", NAME, now, msg);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: bench %s stopped at cycle %0d", NAME, now));
  endfunction

  // True contents, polarity map and outstanding fetch, as specified
  word_t shadow[DEPTH];
  int mb = 0;
  bit mpl = 1'b0;
  bit mph = 1'b0;
  bit f_live = 1'b0;
  bit f_full = 1'b0;
  int f_addr = 0;
  word_t f_data;

  function automatic bit pol(int a);
    return (a < mb) ? mpl : mph;
  endfunction

  function automatic bit model_uniform();
    return (mb == 0) || (mb == DEPTH);
  endfunction

  function automatic bit model_dirty();
    return ((mb > 0) && mpl) || ((mb < DEPTH) && mph);
  endfunction

  function automatic bit model_edge_down();
    return (mb > 0) && mpl;
  endfunction

  function automatic int model_edge();
    return model_edge_down() ? mb - 1 : mb;
  endfunction

  function automatic bit step_legal(int a, bit down);
    if (down) return (!model_uniform() && a == mb - 1) || (model_uniform() && a == DEPTH - 1);
    return (!model_uniform() && a == mb) || (model_uniform() && a == 0);
  endfunction

  // Flip the step word into the other side, re-anchoring a uniform map first
  function automatic void model_step(bit down);
    int a;
    bit pa;
    if (!down) begin
      a   = model_uniform() ? 0 : mb;
      pa  = pol(a);
      mb  = a + 1;
      mpl = !pa;
      if (mb == DEPTH) mph = mpl;
    end else begin
      a   = model_uniform() ? DEPTH - 1 : mb - 1;
      pa  = pol(a);
      mb  = a;
      mph = !pa;
      if (mb == 0) mpl = mph;
    end
  endfunction

  // Compare raw contents with the models, or ask for it at the start of the next cycle
  bit shadow_valid = 1'b0;
  string check_request = "";

  function automatic void request_check(string where);
    check_request = where;
  endfunction

  function automatic void full_check(string where);
    if (!shadow_valid) return;
    for (int a = 0; a < DEPTH; a++) begin
      if (u_ram.mem[a] !== (shadow[a] ^ {WIDTH{pol(a)}})) begin
        error(
            $sformatf(
            "%s: word %0d raw %h, true %h, polarity %0d", where, a, u_ram.mem[a], shadow[a], pol(a)
            ));
        return;
      end
    end
  endfunction

  // Statistics
  int unsigned st_mission_reads = 0;
  int unsigned st_mission_writes = 0;
  int unsigned st_test_reads = 0;
  int unsigned st_wb_landed = 0;
  int unsigned st_wb_refused = 0;
  int unsigned st_kills = 0;
  int unsigned st_edge_up = 0;
  int unsigned st_edge_down = 0;
  int unsigned st_full_checks = 0;
  int unsigned st_forced = 0;
  int unsigned st_forced_min_gap = 0;
  int unsigned st_last_forced = 0;
  bit st_any_forced = 1'b0;
  int unsigned st_wait_max = 0;
  int unsigned st_wait_max_all = 0;
  int unsigned st_accesses = 0;
  int unsigned st_waited = 0;
  int unsigned st_release_accesses = 0;
  int unsigned st_restores = 0;
  int unsigned st_restore_down = 0;
  int unsigned st_restore_up = 0;
  int unsigned st_runs = 0;
  int unsigned st_aborts = 0;
  int unsigned st_reset_dirty = 0;
  int unsigned st_reset_restore = 0;
  int unsigned st_injected[NUM_KINDS];
  int unsigned st_refused_kind[NUM_KINDS];

  // Sampled values of the current cycle
  bit s_rst_n;
  bit prev_rst_n = 1'b0;
  bit s_accepted;
  bit s_grant;
  bit s_kill;
  bit s_refused;
  bit s_mw;
  bit s_forced;

  // Returns expected in the next cycle
  bit exp_m_rvalid = 1'b0;
  word_t exp_m_rdata;
  bit exp_t_rvalid = 1'b0;
  word_t exp_t_rdata;
  obm_tag_t exp_t_tag;

  event sb_done;

  // Scoreboard for one cycle, sampled in its second half
  function automatic void scoreboard();
    bit first_after_release;
    bit exp_grant;
    bit exp_kill;
    bit capture = 1'b0;
    word_t capture_data;
    bit edge_write;
    bit legal;
    word_t exp_wdata;
    int a;

    s_rst_n = rst_n;
    first_after_release = s_rst_n && !prev_rst_n;
    s_accepted = m_req && m_ready;
    s_grant = test_if.grant;
    s_kill = map_if.fetch_kill;
    s_refused = map_if.wb_refused;
    s_mw = map_if.mw_accept;
    s_forced = s_rst_n && prev_rst_n && !m_ready;

    // Check read returns of the previous cycle
    if (m_rvalid !== exp_m_rvalid)
      error($sformatf("m_rvalid %b, expected %b", m_rvalid, exp_m_rvalid));
    else if (exp_m_rvalid && m_rdata !== exp_m_rdata)
      error($sformatf("mission read data %h, expected %h", m_rdata, exp_m_rdata));
    if (test_if.rd_valid !== exp_t_rvalid)
      error($sformatf("rd_valid %b, expected %b", test_if.rd_valid, exp_t_rvalid));
    else if (exp_t_rvalid) begin
      if (test_if.rd_data !== exp_t_rdata)
        error($sformatf("test read data %h, expected %h", test_if.rd_data, exp_t_rdata));
      if (test_if.rd_tag !== exp_t_tag) error("test read tag");
      capture = exp_t_tag.fetch;
      capture_data = test_if.rd_data;
    end
    exp_m_rvalid = 1'b0;
    exp_t_rvalid = 1'b0;

    // Check map outputs against the model
    if (map_if.dirty !== model_dirty())
      error($sformatf("dirty %b, model B %0d %0d/%0d", map_if.dirty, mb, mpl, mph));
    if (map_if.edge_down !== model_edge_down()) error("edge_down");
    if (model_dirty() && map_if.edge_addr !== AW'(model_edge())) error("edge_addr");
    if (map_if.fetch_live !== f_live) error("fetch_live");
    if (map_if.m_rst !== !s_rst_n) error("m_rst");
    if (now % FULL_CHECK_EVERY == 0 || check_request != "") begin
      full_check(check_request != "" ? check_request : "periodic");
      check_request = "";
      st_full_checks++;
    end

    // Mission reset
    if (!s_rst_n) begin
      if (m_ready || test_if.grant || ram_ce) error("access during mission reset");
      mb = 0;
      mpl = 1'b0;
      mph = 1'b0;
      f_live = 1'b0;
      f_full = 1'b0;
      for (int i = 0; i < DEPTH; i++) shadow[i] = u_ram.mem[i];
      shadow_valid = 1'b1;
      prev_rst_n   = 1'b0;
      return;
    end
    if (first_after_release && m_ready) error("ready high in the first cycle after mission reset");

    // Forced slot spacing
    if (s_forced) begin
      if (st_any_forced && (now - st_last_forced < st_forced_min_gap || st_forced_min_gap == 0))
        st_forced_min_gap = now - st_last_forced;
      if (st_any_forced && now - st_last_forced < OBM_MIN_FORCE_SPACING)
        error($sformatf("forced slots %0d cycles apart", now - st_last_forced));
      if (!FORCED_SLOT_EN) error("forced slot in a build without forced slots");
      st_any_forced  = 1'b1;
      st_last_forced = now;
      st_forced++;
    end

    // Mission access
    exp_kill = 1'b0;
    if (s_accepted) begin
      a = int'(m_addr);
      if (!ram_ce || ram_we !== m_we || ram_addr !== m_addr)
        error("mission access not on the RAM pins");
      if (!m_we) begin
        exp_m_rvalid = 1'b1;
        exp_m_rdata  = shadow[a];
        st_mission_reads++;
      end else begin
        edge_write = reorg && model_dirty() && a == model_edge();
        exp_kill   = edge_write || (f_live && a == f_addr);
        exp_wdata  = edge_write ? m_wdata : m_wdata ^ {WIDTH{pol(a)}};
        if (ram_wdata !== exp_wdata)
          error($sformatf("mission write raw %h, expected %h", ram_wdata, exp_wdata));
        shadow[a] = m_wdata;
        st_mission_writes++;
        if (edge_write) begin
          if (model_edge_down()) st_edge_down++;
          else st_edge_up++;
          model_step(model_edge_down());
        end
        if (exp_kill) begin
          f_live = 1'b0;
          st_kills++;
        end
      end
    end
    if (s_kill !== exp_kill) error($sformatf("fetch_kill %b, expected %b", s_kill, exp_kill));
    if (s_mw !== (s_accepted && m_we)) error("mw_accept");

    // Test access
    exp_grant = t_valid && !s_accepted;
    if (s_grant !== exp_grant) error($sformatf("grant %b, expected %b", s_grant, exp_grant));
    if (s_grant && !t_write) begin
      a = int'(t_addr);
      if (!ram_ce || ram_we || ram_addr !== t_addr) error("test read not on the RAM pins");
      exp_t_rvalid = 1'b1;
      exp_t_rdata = shadow[a] ^ {WIDTH{pol(a)}};
      exp_t_tag = t_tag;
      st_test_reads++;
      if (t_tag.fetch) begin
        f_live  = 1'b1;
        f_full  = 1'b0;
        f_addr  = a;
        capture = 1'b0;
      end
    end
    if (s_grant && t_write) begin
      a = int'(t_addr);
      legal = f_live && f_full && a == f_addr && step_legal(a, t_down);
      if (legal) begin
        if (f_data !== (shadow[a] ^ {WIDTH{pol(a)}}))
          error("fetched word is stale at its write-back");
        if (!ram_ce || !ram_we || ram_addr !== t_addr || ram_wdata !== ~f_data)
          error("write-back not on the RAM pins");
        if (s_refused)
          error($sformatf(
                "legal write-back refused: a %0d down %0d, model B %0d %0d/%0d fetch %0d/%0d@%0d, unit B %0d %0d/%0d fetch %0d/%0d@%0d kind %0d",
                a,
                t_down,
                mb,
                mpl,
                mph,
                f_live,
                f_full,
                f_addr,
                u_wrapper.b_q,
                u_wrapper.p_low_q,
                u_wrapper.p_high_q,
                u_wrapper.fetch_live_q,
                u_wrapper.fetch_full_q,
                u_wrapper.fetch_addr_q,
                kind
                ));
        model_step(t_down);
        f_live = 1'b0;
        st_wb_landed++;
      end else begin
        if (!s_refused) error("illegal write-back not refused");
        if (ram_ce) error("refused write-back reached the RAM");
        st_wb_refused++;
      end
    end else if (s_refused) begin
      error("wb_refused without a granted write-back");
    end
    if (!s_accepted && !s_grant && ram_ce) error("RAM enabled in an idle cycle");

    // The fetched word is registered at the end of its return cycle
    if (capture) begin
      f_full = 1'b1;
      f_data = capture_data;
    end

    // Drop clears the fetch
    if (drop) begin
      f_live = 1'b0;
      f_full = 1'b0;
    end
    prev_rst_n = s_rst_n;
  endfunction

  // Mission agent
  mission_mode_e mmode = M_OFF;
  int unsigned m_load = 50;
  int unsigned m_we_pct = 20;
  int unsigned m_hot_pct = 0;
  int m_hot_word = 0;
  int unsigned m_idle_every = 0;
  int unsigned m_write_every = 0;
  bit release_access = 1'b1;
  mission_op_t mq[$];

  function automatic void set_mmode(mission_mode_e mode);
    if (mode == M_OFF) begin
      mq.delete();
      nx_req = 1'b0;
    end
    mmode = mode;
  endfunction

  function automatic int pick_addr();
    int unsigned sel;
    if (!rng.chance(m_hot_pct)) return rng.below(DEPTH);
    sel = rng.below(4);
    if (sel == 0 && model_dirty()) return model_edge();
    if (sel == 1 && f_live) return f_addr;
    if (sel == 2) return m_hot_word;
    return rng.below(2) == 0 ? 0 : DEPTH - 1;
  endfunction

  function automatic mission_op_t new_op(bit we, int addr, bit release_op);
    mission_op_t op;
    op.we = we;
    op.addr = addr;
    op.wdata = rand_word();
    op.arrival = now + 1;
    op.release_access = release_op;
    return op;
  endfunction

  function automatic void present_head();
    if (mq.size() == 0) begin
      nx_req = 1'b0;
      return;
    end
    nx_req = 1'b1;
    nx_we = mq[0].we;
    nx_addr = mq[0].addr;
    nx_wdata = mq[0].wdata;
  endfunction

  function automatic void mission_agent();
    int unsigned waited;
    bit arrive;
    if (mmode == M_OFF) return;

    // Retire the accepted head and measure its wait
    if (s_accepted) begin
      if (mq.size() == 0) error("mission agent lost its request");
      else begin
        waited = now - mq[0].arrival;
        if (mq[0].release_access) begin
          if (waited != 1) error($sformatf("access after mission reset waited %0d cycles", waited));
          st_release_accesses++;
        end else begin
          st_accesses++;
          if (waited > 0) st_waited++;
          if (waited > st_wait_max) st_wait_max = waited;
          if (waited > st_wait_max_all) st_wait_max_all = waited;
          if (waited > 1) error($sformatf("mission access waited %0d cycles", waited));
        end
        void'(mq.pop_front());
      end
    end

    // Masters are reset with their array
    if (!nx_rst_n) begin
      mq.delete();
      nx_req = 1'b0;
      return;
    end
    if (!s_rst_n) begin
      mq.delete();
      nx_req = 1'b0;
      return;
    end

    // Generate the next request
    arrive = 1'b0;
    unique case (mmode)
      M_RANDOM: arrive = (mq.size() == 0) && rng.chance(m_load);
      M_QUEUE: arrive = rng.chance(m_load);
      M_SAT: arrive = mq.size() == 0;
      default: arrive = 1'b0;
    endcase
    if (m_idle_every != 0 && (now + 1) % m_idle_every == 0 && mmode != M_QUEUE) arrive = 1'b0;
    if (arrive && mq.size() <= 1024) begin
      if (m_write_every != 0) begin
        if ((now + 1) % m_write_every == 0) mq.push_back(new_op(1'b1, m_hot_word, 1'b0));
        else mq.push_back(new_op(1'b0, pick_addr(), 1'b0));
      end else begin
        mq.push_back(new_op(rng.chance(m_we_pct), pick_addr(), 1'b0));
      end
    end
    present_head();
  endfunction

  // Sequencer agent
  test_mode_e tmode = T_OFF;
  bit abort_on_write = 1'b0;
  bit ext_reads = 1'b1;
  int unsigned inject_pct = 0;
  int elem = 0;
  int word = 0;
  word_step_e wstep = W_READ;
  int gap_left = 0;
  bit gap_read = 1'b0;
  int gap_addr = 0;
  illegal_e kind = K_NONE;
  int target = 0;
  bit target_down = 1'b0;
  int fetch_target = 0;
  int wrong_addr = 0;
  int linger = 0;
  bit restore_first_step = 1'b0;

  function automatic bit elem_scan2(int e);
    return e == 1 || e == 3 || e == 6 || e == 8;
  endfunction

  function automatic bit elem_down(int e);
    return e >= 5;
  endfunction

  function automatic int word_addr();
    return elem_down(elem) ? DEPTH - 1 - word : word;
  endfunction

  function automatic int other_addr(int a);
    return (a + 1 + rng.below(DEPTH - 1)) % DEPTH;
  endfunction

  function automatic void set_read(int addr, bit fetch);
    nx_valid = 1'b1;
    nx_write = 1'b0;
    nx_down = 1'b0;
    nx_taddr = addr;
    nx_tag = '0;
    nx_tag.fetch = fetch;
    nx_tag.compress = !fetch;
    nx_tag.last = addr[0];
    nx_tag.sig = obm_sig_e'(addr % 10);
  endfunction

  function automatic void set_wb(int addr, bit down);
    nx_valid = 1'b1;
    nx_write = 1'b1;
    nx_down  = down;
    nx_taddr = addr;
    nx_tag   = '0;
  endfunction

  function automatic void set_idle();
    nx_valid = 1'b0;
    nx_write = 1'b0;
  endfunction

  // Aim a fetch at the step word, sometimes preceded by an illegal operation
  function automatic void enter_fetch();
    wstep = W_FETCH;
    kind = K_NONE;
    target = (tmode == T_REORG) ? model_edge() : word_addr();
    target_down = (tmode == T_REORG) ? model_edge_down() : elem_down(elem);
    fetch_target = target;
    if (!rng.chance(inject_pct)) return;
    if (rng.chance(50) && !(f_live && f_addr == target)) begin
      kind = K_NOFETCH;
    end else begin
      kind = K_OFFEDGE;
      fetch_target = other_addr(target);
    end
  endfunction

  // After a granted fetch, choose the gap and the write-back form
  function automatic void enter_gap();
    kind = K_NONE;
    if (rng.chance(inject_pct)) begin
      unique case (rng.below(
          3
      ))
        0: kind = K_DIR;
        1: kind = K_EARLY;
        default: kind = K_ADDR;
      endcase
    end
    if (kind == K_ADDR) wrong_addr = other_addr(target);
    if (kind == K_EARLY) begin
      wstep = W_WB;
      return;
    end
    wstep = W_GAP;
    gap_read = rng.chance(30);
    gap_addr = rng.below(DEPTH);
    gap_left = 1 + rng.below(2);
  endfunction

  function automatic void enter_word();
    if (tmode == T_REORG) begin
      enter_fetch();
    end else if (elem_scan2(elem)) begin
      if (ext_reads) wstep = W_EXT;
      else enter_fetch();
    end else begin
      wstep = W_READ;
    end
  endfunction

  function automatic void start_run();
    tmode = T_RUN;
    elem  = 0;
    word  = 0;
    kind  = K_NONE;
    enter_word();
  endfunction

  function automatic void start_reorg();
    tmode = T_REORG;
    restore_first_step = 1'b1;
    enter_fetch();
  endfunction

  function automatic void next_word();
    if (tmode == T_REORG) begin
      enter_fetch();
      return;
    end
    word++;
    if (word == DEPTH) begin
      word = 0;
      elem++;
      if (elem == NUM_ELEMENTS) begin
        st_runs++;
        if (model_dirty()) error("map dirty after a complete run");
        request_check("after run");
        tmode = T_IDLE;
        return;
      end
    end
    enter_word();
  endfunction

  function automatic void wb_granted();
    if (s_refused) begin
      if (kind == K_NONE) error("agent write-back refused");
      else st_refused_kind[kind]++;
      if (kind == K_OFFEDGE) enter_fetch();
      else kind = K_NONE;
      return;
    end
    if (kind == K_DIR || kind == K_ADDR || kind == K_OFFEDGE) error("illegal write-back landed");
    if (restore_first_step) begin
      restore_first_step = 1'b0;
      if (t_down) st_restore_down++;
      else st_restore_up++;
    end
    next_word();
  endfunction

  function automatic void advance_on_grant();
    unique case (wstep)
      W_READ: next_word();
      W_EXT: enter_fetch();
      W_FETCH: begin
        if (kind == K_NOFETCH) begin
          if (!s_refused) error("write-back without a fetch landed");
          else st_refused_kind[K_NOFETCH]++;
          kind = K_NONE;
        end else if (kind == K_OFFEDGE) begin
          wstep = W_GAP;
          gap_read = 1'b0;
          gap_left = 1;
        end else begin
          enter_gap();
        end
      end
      W_GAP: gap_read = 1'b0;
      W_WB: wb_granted();
      default: ;
    endcase
  endfunction

  function automatic void present();
    unique case (wstep)
      W_READ:  set_read(word_addr(), 1'b0);
      W_EXT:   set_read(word_addr(), 1'b0);
      W_FETCH: begin
        if (kind == K_NOFETCH) set_wb(target, target_down);
        else set_read(fetch_target, 1'b1);
      end
      W_GAP: begin
        if (gap_read) begin
          set_read(gap_addr, 1'b0);
        end else if (gap_left > 0) begin
          gap_left--;
          set_idle();
        end else begin
          wstep = W_WB;
        end
      end
      default: ;
    endcase
    if (wstep == W_WB) begin
      unique case (kind)
        K_DIR: set_wb(target, !target_down);
        K_ADDR: set_wb(wrong_addr, target_down);
        K_OFFEDGE: set_wb(fetch_target, target_down);
        default: set_wb(target, target_down);
      endcase
    end
  endfunction

  function automatic void test_agent();
    bit granted;
    granted = s_grant && t_valid;
    nx_drop = 1'b0;
    if (tmode == T_OFF) return;

    // Mission reset drops everything
    if (!s_rst_n || !nx_rst_n) begin
      if (tmode == T_RUN || tmode == T_REORG) tmode = T_IDLE;
      nx_reorg = 1'b0;
      linger   = 0;
      set_idle();
      return;
    end

    unique case (tmode)
      T_IDLE: begin
        if (linger > 0) linger--;
        else nx_reorg = 1'b0;
        set_idle();
      end

      T_READS: begin
        nx_reorg = 1'b0;
        if (granted || !t_valid || t_write) set_read(rng.below(DEPTH), 1'b0);
      end

      T_RUN, T_REORG: begin
        nx_reorg = tmode == T_REORG;

        // Abort on a mission write
        if (tmode == T_RUN && abort_on_write && s_mw) begin
          st_aborts++;
          nx_drop  = 1'b1;
          nx_reorg = 1'b1;
          start_reorg();
          set_idle();
          return;
        end

        if (granted) advance_on_grant();

        // A killed fetch, or a moved edge, is aimed again
        if (s_kill && tmode != T_IDLE) begin
          if ((wstep == W_GAP || wstep == W_WB) && !f_live) enter_fetch();
          else if (wstep == W_FETCH && tmode == T_REORG) enter_fetch();
        end

        // Restore finished
        if (tmode == T_REORG && !model_dirty()) begin
          st_restores++;
          request_check("after restore");
          tmode = T_IDLE;
          linger = rng.below(4);
          nx_reorg = linger != 0;
          set_idle();
          return;
        end

        if (tmode == T_IDLE) set_idle();
        else present();
      end

      default: ;
    endcase
  endfunction

  // Per-cycle sampling, checking and stimulus
  always @(negedge clk) begin
    scoreboard();
    mission_agent();
    test_agent();
    now++;
    ->sb_done;
  end

  task automatic cycles(int n);
    repeat (n) @(sb_done);
  endtask

  task automatic wait_until_run_done(int limit, string what);
    int n = 0;
    while (tmode == T_RUN || tmode == T_REORG) begin
      @(sb_done);
      n++;
      if (n > limit) begin
        error($sformatf("%s did not finish in %0d cycles", what, limit));
        return;
      end
    end
  endtask

  // Present a mission access in the first cycle after the release
  function automatic void release_hook();
    mission_op_t op;
    if (mmode == M_OFF || mmode == M_IDLE || !release_access) return;
    op = new_op(rng.chance(50), rng.below(DEPTH), 1'b1);
    op.arrival = now;
    mq.delete();
    mq.push_back(op);
    present_head();
  endfunction

  task automatic release_reset();
    nx_rst_n = 1'b1;
    release_hook();
  endtask

  task automatic mission_reset(int length);
    nx_rst_n = 1'b0;
    cycles(length);
    release_reset();
    cycles(1);
  endtask

  function automatic void reset_wait_stats();
    st_wait_max = 0;
    st_accesses = 0;
    st_waited = 0;
    st_forced = 0;
    st_forced_min_gap = 0;
  endfunction

  // Directed drive helpers, agents off
  task automatic drive_mission(bit we, int addr, word_t wdata);
    nx_req = 1'b1;
    nx_we = we;
    nx_addr = addr;
    nx_wdata = wdata;
  endtask

  task automatic drive_test(bit write, int addr, bit down, bit fetch);
    nx_valid = 1'b1;
    nx_write = write;
    nx_taddr = addr;
    nx_down = down;
    nx_tag = '0;
    nx_tag.fetch = fetch && !write;
  endtask

  task automatic drive_quiet();
    nx_req   = 1'b0;
    nx_valid = 1'b0;
    nx_write = 1'b0;
  endtask

  // Present one test operation and hold it until granted
  task automatic test_op(bit write, int addr, bit down, bit fetch);
    drive_test(write, addr, down, fetch);
    do @(sb_done); while (!s_grant);
    nx_valid = 1'b0;
  endtask

  task automatic step_word(int addr, bit down);
    test_op(1'b0, addr, 1'b0, 1'b1);
    cycles(1);
    test_op(1'b1, addr, down, 1'b0);
  endtask

  // Bring the map to a dirty state from clean: k steps up from 0 or down from the top
  task automatic make_dirty(int k, bit down);
    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    nx_reorg = 1'b0;
    mission_reset(2);
    cycles(1);
    for (int i = 0; i < k; i++) step_word(down ? DEPTH - 1 - i : i, down);
    cycles(1);
  endtask

  function automatic void set_allow_illegal(bit allow);
    u_wrapper.u_wrapper_chk.allow_illegal_wb = allow;
  endfunction

  // Phases
  task automatic phase_traffic();
    $display("[%s] traffic: random mission reads and writes, test reads (cycle %0d)", NAME, now);
    mmode = M_RANDOM;
    m_load = 60;
    m_we_pct = 30;
    tmode = T_READS;
    cycles(20000);
    $display("[%s] traffic: %0d mission reads checked, %0d writes, %0d test reads", NAME,
             st_mission_reads, st_mission_writes, st_test_reads);
  endtask

  task automatic phase_runs();
    $display("[%s] runs: full scans with mission traffic, no abort (cycle %0d)", NAME, now);
    abort_on_write = 1'b0;
    mmode = M_RANDOM;
    m_load = 50;
    m_we_pct = 20;
    m_hot_pct = 30;
    for (int r = 0; r < 6; r++) begin
      start_run();
      wait_until_run_done(60 * DEPTH * 20, "run");
    end
    m_hot_pct = 0;
    $display("[%s] runs: %0d runs done, %0d write-backs, %0d fetches killed", NAME, st_runs,
             st_wb_landed, st_kills);
  endtask

  task automatic phase_aborts();
    int unsigned restores_before = st_restores;
    $display("[%s] aborts: runs aborted by mission writes, then restored (cycle %0d)", NAME, now);
    abort_on_write = 1'b1;
    mmode = M_RANDOM;
    m_load = 40;
    m_hot_pct = 20;
    for (int r = 0; r < 64; r++) begin
      m_we_pct = 0;
      start_run();
      // Let the run reach a random point before writes come
      cycles(rng.below(30 * DEPTH));
      m_we_pct = 5;
      wait_until_run_done(200 * DEPTH * 20, "aborted run");
      cycles(4);
    end
    m_we_pct = 20;
    m_hot_pct = 0;
    abort_on_write = 1'b0;
    $display("[%s] aborts: %0d aborts, %0d restores (%0d first step down, %0d up), %0d edge writes",
             NAME, st_aborts, st_restores - restores_before, st_restore_down, st_restore_up,
             st_edge_up + st_edge_down);
    if (st_restore_down == 0 || st_restore_up == 0) error("restores did not cover both directions");
  endtask

  task automatic phase_edge();
    int unsigned up_before = st_edge_up;
    int unsigned down_before = st_edge_down;
    $display("[%s] edge: restores under mission writes aimed at the edge word (cycle %0d)", NAME,
             now);
    mmode = M_RANDOM;
    m_load = 50;
    m_we_pct = 50;
    m_hot_pct = 80;
    for (int r = 0; r < 40; r++) begin
      make_dirty(1 + rng.below(DEPTH - 1), r % 2 == 1);
      mmode = M_RANDOM;
      start_reorg();
      nx_reorg = 1'b1;
      wait_until_run_done(100 * DEPTH, "edge restore");
    end
    m_hot_pct = 0;
    m_we_pct  = 20;
    $display("[%s] edge: %0d edge writes stepping up, %0d stepping down", NAME,
             st_edge_up - up_before, st_edge_down - down_before);
    if (st_edge_up == up_before || st_edge_down == down_before)
      error("edge writes did not cover both directions");
  endtask

  task automatic phase_illegal();
    int unsigned refused_before = st_wb_refused;
    int unsigned injected = 0;
    int unsigned refused_kinds = 0;
    $display("[%s] illegal: write-backs off the edge, wrong way, without fetch, early (cycle %0d)",
             NAME, now);
    set_allow_illegal(1'b1);
    inject_pct = 40;
    mmode = M_RANDOM;
    m_load = 30;
    m_we_pct = 10;
    for (int r = 0; r < 16; r++) begin
      abort_on_write = r >= 4;
      m_we_pct = (r >= 4) ? 5 : 1;
      start_run();
      wait_until_run_done(200 * DEPTH * 20, "run with illegal write-backs");
      cycles(4);
    end
    abort_on_write = 1'b0;
    inject_pct = 0;
    cycles(4);
    set_allow_illegal(1'b0);
    for (int k = 1; k < NUM_KINDS; k++) begin
      injected += st_injected[k];
      refused_kinds += st_refused_kind[k];
    end
    $display(
        "[%s] illegal: %0d refused (wrong way %0d, early %0d, no fetch %0d, address %0d, off edge %0d)",
        NAME, st_wb_refused - refused_before, st_refused_kind[K_DIR], st_refused_kind[K_EARLY],
        st_refused_kind[K_NOFETCH], st_refused_kind[K_ADDR], st_refused_kind[K_OFFEDGE]);
    for (int k = 1; k < NUM_KINDS; k++)
      if (st_refused_kind[k] == 0) error($sformatf("illegal kind %0d never refused", k));
    if (st_wb_refused - refused_before != refused_kinds)
      error("refusals do not match the illegal write-backs presented");
  endtask

  task automatic phase_conflicts();
    int e;
    word_t y;
    $display("[%s] conflicts: directed cases on one word (cycle %0d)", NAME, now);
    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    nx_reorg = 1'b0;
    set_allow_illegal(1'b1);

    // Mission write to the fetched word between fetch and write-back
    make_dirty(DEPTH / 2, 1'b0);
    e = mb;
    test_op(1'b0, e, 1'b0, 1'b1);
    drive_mission(1'b1, e, rand_word());
    cycles(1);
    if (!s_kill) error("mission write to the fetched word did not kill the fetch");
    drive_quiet();
    test_op(1'b1, e, 1'b0, 1'b0);
    if (!s_refused) error("write-back after a killed fetch was not refused");
    drive_mission(1'b0, e, '0);
    cycles(1);
    drive_quiet();
    cycles(2);
    full_check("write between fetch and write-back");

    // Same, with the write in the cycle after capture
    test_op(1'b0, e, 1'b0, 1'b1);
    cycles(1);
    drive_mission(1'b1, e, rand_word());
    cycles(1);
    if (!s_kill) error("late mission write did not kill the fetch");
    drive_quiet();
    test_op(1'b1, e, 1'b0, 1'b0);
    if (!s_refused) error("write-back after a late kill was not refused");
    cycles(1);

    // Edge write stepping down, then a mission read of that word in the next cycle
    make_dirty(DEPTH / 2 + 1, 1'b0);
    nx_reorg = 1'b1;
    cycles(1);
    e = model_edge();
    if (!model_edge_down()) error("expected a downward edge");
    y = rand_word();
    drive_mission(1'b1, e, y);
    cycles(1);
    if (!s_kill || mb != e) error("edge write did not step down");
    drive_mission(1'b0, e, '0);
    cycles(1);
    drive_quiet();
    cycles(1);
    if (shadow[e] !== y) error("edge word lost its value");

    // Edge write stepping up
    nx_reorg = 1'b0;
    make_dirty(DEPTH / 2 - 1, 1'b1);
    nx_reorg = 1'b1;
    cycles(1);
    e = model_edge();
    if (model_edge_down()) error("expected an upward edge");
    drive_mission(1'b1, e, rand_word());
    cycles(1);
    if (!s_kill || mb != e + 1) error("edge write did not step up");
    drive_mission(1'b0, e, '0);
    cycles(1);
    drive_quiet();
    cycles(1);

    // Mission write to the edge word against its pending write-back in the same cycle
    e = model_edge();
    test_op(1'b0, e, 1'b0, 1'b1);
    cycles(1);
    drive_test(1'b1, e, model_edge_down(), 1'b0);
    drive_mission(1'b1, e, rand_word());
    cycles(1);
    if (s_grant || !s_accepted || !s_kill)
      error("mission write did not win against the write-back");
    nx_req = 1'b0;
    cycles(1);
    if (!s_grant || !s_refused) error("stale write-back after an edge write was not refused");
    drive_quiet();
    cycles(1);

    // Mission read of the word written back in the previous cycle
    e = model_edge();
    test_op(1'b0, e, 1'b0, 1'b1);
    cycles(1);
    test_op(1'b1, e, model_edge_down(), 1'b0);
    if (s_refused) error("edge write-back refused");
    drive_mission(1'b0, e, '0);
    cycles(1);
    drive_quiet();
    cycles(2);

    // Edge write with the map clean does nothing special
    while (model_dirty()) step_word(model_edge(), model_edge_down());
    drive_mission(1'b1, 0, rand_word());
    cycles(1);
    drive_mission(1'b1, DEPTH - 1, rand_word());
    cycles(1);
    drive_quiet();
    nx_reorg = 1'b0;
    cycles(2);
    full_check("conflicts");
    set_allow_illegal(1'b0);
  endtask

  task automatic phase_dr3();
    word_t y;
    $display("[%s] DR-3: mission reset in mid-restore, write in the first cycle after (cycle %0d)",
             NAME, now);
    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    set_allow_illegal(1'b1);
    make_dirty(1, 1'b0);
    nx_reorg = 1'b1;
    if (model_edge() != 0) error("DR-3 setup: edge is not word 0");
    test_op(1'b0, 0, 1'b0, 1'b1);
    cycles(2);

    // Keep the write-back blocked by mission reads, then reset for one cycle
    drive_test(1'b1, 0, 1'b1, 1'b0);
    drive_mission(1'b0, 1 % DEPTH, '0);
    cycles(2);
    nx_rst_n = 1'b0;
    nx_req   = 1'b0;
    cycles(1);
    nx_rst_n = 1'b1;
    y = rand_word();
    drive_mission(1'b1, 0, y);
    cycles(1);
    if (m_ready) error("DR-3: ready high in the first cycle after reset");
    if (s_grant && !s_refused) error("DR-3: stale write-back was not refused");
    cycles(1);
    if (!s_accepted) error("DR-3: write not accepted in the second cycle after reset");
    nx_req = 1'b0;
    drive_test(1'b1, 0, 1'b1, 1'b0);
    cycles(3);
    drive_quiet();
    nx_reorg = 1'b0;
    cycles(2);
    if (u_ram.mem[0] !== y) error("DR-3: stale write-back landed on word 0");
    else
      $display(
          "[%s] DR-3: word 0 keeps the mission value, stale write-back refused (cycle %0d)",
          NAME,
          now
      );
    set_allow_illegal(1'b0);
  endtask

  task automatic phase_dr14();
    int unsigned forced_at;
    int unsigned next_forced = 0;
    if (!FORCED_SLOT_EN) return;
    $display("[%s] DR-14: forced slot, one-cycle mission reset, spacing kept (cycle %0d)", NAME,
             now);
    nx_force_en = 1'b1;
    nx_force_wait = 1;
    tmode = T_READS;
    mmode = M_RANDOM;
    m_load = 90;
    m_we_pct = 0;
    do @(sb_done); while (!s_forced);
    forced_at = now - 1;
    nx_rst_n  = 1'b0;
    cycles(1);
    release_reset();
    for (int i = 0; i < 80 && next_forced == 0; i++) begin
      @(sb_done);
      if (s_forced) next_forced = now - 1;
    end
    $display("[%s] DR-14: next forced slot %0d cycles later (target at least %0d)", NAME,
             next_forced - forced_at, OBM_MIN_FORCE_SPACING);
    if (next_forced == 0) error("DR-14: no forced slot after the reset");
    else if (next_forced - forced_at < OBM_MIN_FORCE_SPACING)
      error("DR-14: forced slots too close");
    nx_force_wait = OBM_FORCE_WAIT_RESET;
    tmode = T_IDLE;
    m_we_pct = 20;
  endtask

  task automatic phase_dr2();
    int n = 0;
    int unsigned edge_before = st_edge_up + st_edge_down;
    $display(
        "[%s] DR-2: hot edge word written every 8 cycles, reads in 15 of 16 cycles (cycle %0d)",
        NAME, now);
    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    m_hot_word = (DEPTH > 7) ? 7 : DEPTH - 1;
    make_dirty((m_hot_word + 4 < DEPTH) ? m_hot_word + 4 : DEPTH, 1'b0);
    mmode = M_SAT;
    m_write_every = 8;
    m_idle_every = 16;
    m_hot_pct = 0;
    start_reorg();
    nx_reorg = 1'b1;
    while (tmode == T_REORG && n < 100000) begin
      @(sb_done);
      n++;
    end
    $display("[%s] DR-2: restore finished in %0d cycles, %0d edge writes", NAME, n,
             st_edge_up + st_edge_down - edge_before);
    if (tmode == T_REORG) error("DR-2: restore did not finish");
    m_write_every = 0;
    m_idle_every = 0;
    mmode = M_RANDOM;
    tmode = T_IDLE;
  endtask

  // Report one review case and count it
  function automatic void review_result(string name, int errors_before);
    if (errors == errors_before) begin
      review_passed++;
      $display("[%s] %s passed (cycle %0d)", NAME, name, now);
    end else begin
      review_failed++;
      $display("[%s] %s FAILED with %0d errors (cycle %0d)", NAME, name, errors - errors_before,
               now);
    end
  endfunction

  // Mission write under reorganization with a clean map, then a read of the same word
  task automatic dr20_write(int addr);
    word_t x = rand_word();
    int b_before = int'(u_wrapper.b_q);
    bit low_before = u_wrapper.p_low_q;
    bit high_before = u_wrapper.p_high_q;
    drive_mission(1'b1, addr, x);
    cycles(1);
    if (!s_accepted || !reorg)
      error($sformatf("DR-20: write to word %0d not accepted under reorganization", addr));
    if (s_kill) error($sformatf("DR-20: write to word %0d taken as an edge write", addr));
    if (ram_wdata !== x)
      error($sformatf("DR-20: word %0d stored %h, expected %h", addr, ram_wdata, x));
    drive_mission(1'b0, addr, '0);
    cycles(1);
    drive_quiet();
    if (int'(u_wrapper.b_q) != b_before || u_wrapper.p_low_q !== low_before ||
        u_wrapper.p_high_q !== high_before || map_if.dirty)
      error($sformatf("DR-20: write to word %0d moved the map to B %0d %0d/%0d", addr,
                      u_wrapper.b_q, u_wrapper.p_low_q, u_wrapper.p_high_q));
    cycles(1);
    if (!m_rvalid || m_rdata !== x)
      error($sformatf("DR-20: word %0d read back %h, expected %h", addr, m_rdata, x));
    if (u_ram.mem[addr] !== x)
      error($sformatf("DR-20: word %0d raw %h, expected %h", addr, u_ram.mem[addr], x));
  endtask

  task automatic phase_dr20();
    int errors_before;
    $display("[%s] DR-20: reorganization with a clean map, writes to the end words (cycle %0d)",
             NAME, now);
    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    set_allow_illegal(1'b0);

    // Check a clean map at B = 0
    errors_before = errors;
    make_dirty(0, 1'b0);
    if (mb != 0 || model_dirty()) error("DR-20 setup: map not clean at B = 0");
    nx_reorg = 1'b1;
    cycles(1);
    dr20_write(0);
    dr20_write(DEPTH - 1);
    nx_reorg = 1'b0;
    cycles(2);
    full_check("DR-20 at B = 0");
    review_result("DR-20 clean map at B = 0", errors_before);

    // Check a clean map at B = DEPTH, left by two ascending scan2 passes
    errors_before = errors;
    make_dirty(DEPTH, 1'b0);
    for (int a = 0; a < DEPTH; a++) step_word(a, 1'b0);
    cycles(1);
    if (mb != DEPTH || model_dirty()) error("DR-20 setup: map not clean at B = DEPTH");
    nx_reorg = 1'b1;
    cycles(1);
    dr20_write(0);
    dr20_write(DEPTH - 1);
    nx_reorg = 1'b0;
    cycles(2);
    full_check("DR-20 at B = DEPTH");
    review_result("DR-20 clean map at B = DEPTH", errors_before);
    mmode = M_RANDOM;
    tmode = T_IDLE;
  endtask

  task automatic forced_case(string master, mission_mode_e mode, int unsigned load, int fw, bit en);
    reset_wait_stats();
    nx_force_en = en;
    nx_force_wait = fw;
    mmode = mode;
    m_load = load;
    m_we_pct = 10;
    tmode = T_READS;
    cycles(20000);
    $display(
        "[%s] forced: %s master, load %0d%%, FORCE_WAIT %0d, enable %0d: %0d accesses, max wait %0d (target 1), %0d forced slots, closest %0d apart (target %0d)",
        NAME, master, load, fw, en, st_accesses, st_wait_max, st_forced, st_forced_min_gap,
        OBM_MIN_FORCE_SPACING);
  endtask

  task automatic phase_forced();
    $display("[%s] forced: slot rules with queuing and non-queuing masters (cycle %0d)", NAME, now);
    forced_case("queuing", M_QUEUE, 90, 32, 1'b1);
    $display("[%s] DR-10: queuing master at 90%% load, max wait %0d (target 1)", NAME, st_wait_max);
    if (FORCED_SLOT_EN && st_forced == 0) error("no forced slot at 90% load");
    forced_case("queuing", M_QUEUE, 90, 1, 1'b1);
    forced_case("queuing", M_QUEUE, 90, 255, 1'b1);
    forced_case("non-queuing", M_RANDOM, 90, 32, 1'b1);
    if (FORCED_SLOT_EN && st_forced == 0) error("no forced slot for a non-queuing master");
    forced_case("non-queuing", M_RANDOM, 90, 0, 1'b1);
    forced_case("queuing", M_QUEUE, 100, 1, 1'b1);
    if (st_forced > 1) error("forced slots without an idle request cycle");
    forced_case("non-queuing", M_SAT, 100, 1, 1'b1);
    if (st_forced > 1) error("forced slots under a saturated port");
    forced_case("queuing", M_QUEUE, 90, 1, 1'b0);
    if (st_forced != 0) error("forced slot with the enable clear");
    nx_force_en = 1'b1;
    nx_force_wait = OBM_FORCE_WAIT_RESET;
    mmode = M_RANDOM;
    m_load = 50;
    tmode = T_IDLE;
    cycles(8);
  endtask

  task automatic phase_resets();
    int unsigned release_before = st_release_accesses;
    $display("[%s] resets: mission reset in mid-traffic, mid-run and mid-restore (cycle %0d)",
             NAME, now);
    mmode = M_RANDOM;
    m_load = 60;
    m_we_pct = 20;
    for (int r = 0; r < 20; r++) begin
      tmode = T_READS;
      cycles(20 + rng.below(50));
      mission_reset(1 + rng.below(3));
      cycles(3);
    end

    // In a run, once the map is dirty
    abort_on_write = 1'b0;
    for (int r = 0; r < 10; r++) begin
      start_run();
      while (tmode == T_RUN && !(model_dirty() && rng.chance(5))) @(sb_done);
      if (model_dirty()) st_reset_dirty++;
      mission_reset(1 + rng.below(2));
      if (tmode != T_IDLE || model_dirty()) error("run survived a mission reset");
      cycles(3);
    end

    // In a restore
    abort_on_write = 1'b1;
    m_we_pct = 10;
    for (int r = 0; r < 10; r++) begin
      m_we_pct = 0;
      start_run();
      while (!(tmode == T_RUN && model_dirty() && rng.chance(
          10
      ))) begin
        @(sb_done);
        if (tmode == T_IDLE) start_run();
      end
      m_we_pct = 30;
      while (tmode == T_RUN) @(sb_done);
      m_we_pct = 0;
      for (int i = rng.below(8); i > 0 && tmode == T_REORG; i--) @(sb_done);
      if (tmode == T_REORG && model_dirty()) st_reset_restore++;
      mission_reset(1 + rng.below(2));
      if (model_dirty()) error("map dirty after a mission reset");
      cycles(3);
    end
    abort_on_write = 1'b0;
    tmode = T_IDLE;
    $display(
        "[%s] resets: %0d in a dirty run, %0d in a restore, %0d accesses in the first cycle after a reset, each waited 1 cycle",
        NAME, st_reset_dirty, st_reset_restore, st_release_accesses - release_before);
    if (st_reset_dirty == 0 || st_reset_restore == 0) error("resets missed the dirty map");
  endtask

  // Program
  initial begin
    for (int k = 0; k < NUM_KINDS; k++) begin
      st_injected[k] = 0;
      st_refused_kind[k] = 0;
    end
    $display("[%s] start: DEPTH %0d, WIDTH %0d, FORCED_SLOT_EN %0d", NAME, DEPTH, WIDTH,
             FORCED_SLOT_EN);
    nx_rst_n = 1'b0;
    cycles(4);
    nx_rst_n = 1'b1;
    cycles(2);

    phase_traffic();
    phase_runs();
    phase_aborts();
    phase_edge();
    phase_illegal();
    phase_conflicts();
    phase_dr3();
    phase_dr14();
    phase_dr2();
    phase_dr20();
    phase_forced();
    phase_resets();

    set_mmode(M_OFF);
    tmode = T_OFF;
    drive_quiet();
    nx_reorg = 1'b0;
    cycles(4);
    full_check("end");
    $display(
        "[%s] end: %0d mission reads checked, %0d write-backs, %0d refused, %0d full checks, worst mission wait %0d (target 1), review cases %0d passed %0d failed, %0d errors",
        NAME, st_mission_reads, st_wb_landed, st_wb_refused, st_full_checks, st_wait_max_all,
        review_passed, review_failed, errors);
    failed = errors != 0;
    done   = 1'b1;
  end

endmodule
