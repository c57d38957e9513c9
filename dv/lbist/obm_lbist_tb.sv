// Logic BIST block top-level testbench

`include "obm_apb_host.svh"
`include "obm_lbist_sys_agent.svh"
`include "obm_lbist_stream_src.svh"

module obm_lbist_tb #(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned MAX_SHIFT = 1024,
    parameter int unsigned RING_W = 64,
    parameter int unsigned MISR_W = 64,
    parameter int unsigned NUM_INPUTS = 8,
    parameter int unsigned NUM_SIGS = 8,
    parameter bit DET_EN = 1'b1,
    parameter int unsigned CHAIN_LEN = 16,
    parameter int unsigned SE_DELAY = 2
);
  import obm_lbist_pkg::*;
  import obm_lbist_ref_pkg::*;

  localparam int unsigned HALF = 5;
  localparam int unsigned MASK_WORDS = (NUM_CHAINS + 31) / 32;
  localparam int unsigned MISR_WORDS = MISR_W / 32;
  localparam int unsigned SEED_WORDS = RING_W / 32;

  // Register offsets as the target runs name them
  localparam logic [11:0] REG_CTRL = OBL_REG_CTRL;
  localparam logic [11:0] REG_STATUS = OBL_REG_STATUS;
  localparam logic [11:0] REG_CFG = OBL_REG_CFG;
  localparam logic [11:0] REG_SHIFT_LEN = OBL_REG_SHIFT_LEN;
  localparam logic [11:0] REG_PATTERNS = OBL_REG_PATTERNS;
  localparam logic [11:0] REG_INTERVAL = OBL_REG_INTERVAL;
  localparam logic [11:0] REG_TIMING = OBL_REG_TIMING;
  localparam logic [11:0] REG_STREAM_TIMEOUT = OBL_REG_STREAM_TIMEOUT;
  localparam logic [11:0] REG_APPLIED = OBL_REG_APPLIED;
  localparam logic [11:0] REG_CYCLES = OBL_REG_CYCLES;
  localparam logic [11:0] REG_CHECKPOINTS = OBL_REG_CHECKPOINTS;
  localparam logic [11:0] REG_SEED = OBL_REG_SEED;
  localparam logic [11:0] REG_FAIL_SIG = OBL_REG_FAIL_SIG;
  localparam logic [11:0] REG_MASK = OBL_REG_MASK;
  localparam logic [11:0] REG_EXP_SIG = OBL_REG_EXP_SIG;

  // Power-on defaults, the model's signatures of the default session when generated
`ifdef OBL_POST_DEFAULTS
  `include "obm_lbist_post.svh"
  localparam obl_sig_table_t BUILD_SIGS = POST_SIGS;
  localparam logic [OBL_MAX_CHAINS-1:0] BUILD_MASK = POST_MASK;
  localparam bit POST_BUILD = 1'b1;
`else
  localparam obl_sig_table_t BUILD_SIGS = OBL_DEFAULT_SIGS;
  localparam logic [OBL_MAX_CHAINS-1:0] BUILD_MASK = OBL_DEFAULT_MASK;
  localparam bit POST_BUILD = 1'b0;
`endif

  // Clock, reset and cycle count
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  longint cycle = 0;
  string test_name = "";

  always #(HALF) clk = ~clk;
  always @(posedge clk) cycle <= cycle + 1;

  // Ports
  obm_apb_if apb (.clk(clk));
  obm_lbist_handshake_if sys_bus (.clk(clk));
  obm_lbist_pd_if pd_bus (.clk(clk));

  logic irq;
  logic start = 1'b0;
  logic abort = 1'b0;
  logic done;
  logic pass;
  logic cut_req;
  logic cut_ack;
  logic test_mode;
  logic cut_rst_n;
  logic cut_clk_en;
  logic scan_en;
  logic [NUM_CHAINS-1:0] chain_si;
  logic [NUM_CHAINS-1:0] chain_so;
  logic pd_valid;
  logic pd_ready;
  logic [31:0] pd_data;

  obm_lbist_top #(
      .NUM_CHAINS(NUM_CHAINS),
      .MAX_SHIFT(MAX_SHIFT),
      .RING_W(RING_W),
      .MISR_W(MISR_W),
      .NUM_INPUTS(NUM_INPUTS),
      .NUM_SIGS(NUM_SIGS),
      .DET_EN(DET_EN),
      .DEFAULT_CFG(OBL_DEFAULT_CFG),
      .DEFAULT_SEED(OBL_DEFAULT_SEED),
      .DEFAULT_SIGS(BUILD_SIGS),
      .DEFAULT_MASK(BUILD_MASK)
  ) u_top (
      .clk_i(clk),
      .rst_ni(rst_n),
      .psel_i(apb.psel),
      .penable_i(apb.penable),
      .pwrite_i(apb.pwrite),
      .paddr_i(apb.paddr[11:0]),
      .pwdata_i(apb.pwdata),
      .pstrb_i(apb.pstrb),
      .pprot_i(apb.pprot),
      .prdata_o(apb.prdata),
      .pready_o(apb.pready),
      .pslverr_o(apb.pslverr),
      .irq_o(irq),
      .start_i(start),
      .abort_i(abort),
      .done_o(done),
      .pass_o(pass),
      .cut_req_o(cut_req),
      .cut_ack_i(cut_ack),
      .test_mode_o(test_mode),
      .cut_rst_no(cut_rst_n),
      .cut_clk_en_o(cut_clk_en),
      .scan_en_o(scan_en),
      .chain_si_o(chain_si),
      .chain_so_i(chain_so),
      .pd_valid_i(pd_valid),
      .pd_ready_o(pd_ready),
      .pd_data_i(pd_data)
  );

  // The system resets the core after a block reset or a lost acknowledge
  logic sys_core_rst_n = 1'b1;

  obm_lbist_core #(
      .NUM_CHAINS(NUM_CHAINS),
      .CHAIN_LEN(CHAIN_LEN),
      .SE_DELAY(SE_DELAY)
  ) u_core (
      .clk_i(clk),
      .rst_ni(rst_n),
      .cut_req_i(cut_req),
      .cut_ack_i(cut_ack),
      .test_mode_i(test_mode),
      .cut_rst_ni(cut_rst_n && sys_core_rst_n),
      .cut_clk_en_i(cut_clk_en),
      .scan_en_i(scan_en),
      .chain_si_i(chain_si),
      .chain_so_o(chain_so)
  );

  // Agent buses
  assign sys_bus.rst_n = rst_n;
  assign sys_bus.cut_req = cut_req;
  assign cut_ack = sys_bus.cut_ack;
  assign sys_bus.test_mode = test_mode;
  assign pd_bus.rst_n = rst_n;
  assign pd_valid = pd_bus.valid;
  assign pd_data = pd_bus.data;
  assign pd_bus.ready = pd_ready;
  assign pd_bus.cut_req = cut_req;
  assign pd_bus.cycle = cycle;

  // Session cycle: 0 in the first cycle with test_mode_o high, up to the first RELEASE cycle
  logic core_on = 1'b0;
  longint core_start = 0;
  longint session_cycle;
  assign session_cycle = core_on ? cycle - core_start : (test_mode === 1'b1 ? 0 : -1);
  assign sys_bus.session_cycle = session_cycle;
  assign pd_bus.session_cycle = session_cycle;

  // Shared test state
  obm_apb_host host;
  obm_lbist_sys_agent sys;
  obm_lbist_stream_src src;
  obl_ref_model model;
  obl_core_netlist netlist;
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void error(string text);
    errors++;
    $display("[%0d] ERROR: %s", cycle, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at the first error", test_name));
  endfunction

  function automatic void progress(string text);
    $display("[%0d] %s: %s", cycle, test_name, text);
  endfunction

  // Configuration the block holds, kept by every register write of the tests
  obl_session_t cfg_now;

  // Monitor of the core side
  typedef struct packed {
    logic test_mode;
    logic rst_n;
    logic clk_en;
    logic scan_en;
  } wave_t;

  wave_t wave[$];
  longint mon_req_rise = -1;
  longint mon_req_fall = -1;
  longint mon_c0 = -1;
  longint mon_release = -1;
  longint mon_done = -1;
  longint mon_take = -1;
  int unsigned mon_ends = 0;
  int unsigned mon_requests = 0;
  int unsigned mon_grants = 0;
  int unsigned mon_shift_pulses = 0;
  int unsigned mon_capture_pulses = 0;
  int unsigned mon_errors = 0;

  logic granted = 1'b0;
  logic release_open = 1'b0;
  logic rst_q = 1'b0;
  logic req_q = 1'b0;
  logic ack_q = 1'b0;
  logic done_q = 1'b0;
  logic scan_en_q = 1'b0;
  logic [NUM_CHAINS-1:0] chain_si_q = '0;
  int unsigned since_rise = 1000;
  int unsigned since_fall = 1000;
  int unsigned si_run = 0;

  function automatic void mon_error(string text);
    mon_errors++;
    $display("[%0d] ERROR: %s", cycle, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at the first error", test_name));
  endfunction

  function automatic bit at_mission();
    return test_mode === 1'b0 && cut_rst_n === 1'b1 && cut_clk_en === 1'b1 && scan_en === 1'b0 &&
        chain_si === '0;
  endfunction

  function automatic string core_side();
    return $sformatf("cut_req_o %b test_mode_o %b cut_rst_no %b cut_clk_en_o %b scan_en_o %b chain_si_o %0s",
                     cut_req, test_mode, cut_rst_n, cut_clk_en, scan_en,
                     chain_si === '0 ? "0" : "not 0");
  endfunction

  // Outputs settle right after the rising edge and hold until the next one
  typedef struct packed {
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
    logic irq;
    logic done;
    logic pass;
    logic cut_req;
    logic test_mode;
    logic cut_rst_n;
    logic cut_clk_en;
    logic scan_en;
    logic pd_ready;
  } outputs_t;

  outputs_t out_early;
  logic rst_early = 1'b0;
  logic [NUM_CHAINS-1:0] si_early;

  function automatic outputs_t outputs_now();
    return '{apb.prdata, apb.pready, apb.pslverr, irq, done, pass, cut_req, test_mode, cut_rst_n,
             cut_clk_en, scan_en, pd_ready};
  endfunction

  always @(posedge clk) begin
    #1;
    out_early = outputs_now();
    si_early = chain_si;
    rst_early = rst_n;
  end

  always @(posedge clk) begin
    bit pulse;
    int unsigned si_held;
    pulse = granted && cut_clk_en === 1'b1 && rst_n;
    si_held = chain_si === chain_si_q ? si_run + 1 : 1;

    // Registered outputs never change within a cycle; a reset driven in mid-cycle may
    if (cycle > 1 && rst_n === rst_early && (outputs_now() !== out_early || chain_si !== si_early))
      mon_error($sformatf("an output changed between clock edges: %h then %h", out_early,
                          outputs_now()));

    // Block reset: four outputs forced at once, the others from the first edge in reset
    if (!rst_n && (test_mode !== 1'b0 || cut_rst_n !== 1'b1 || cut_clk_en !== 1'b1 ||
                   scan_en !== 1'b0))
      mon_error($sformatf("forced outputs not at their mission values in a block reset: %0s",
                          core_side()));
    if (!rst_q && cycle > 0 && (!at_mission() || cut_req !== 1'b0))
      mon_error($sformatf("core side not at its mission values %0s: %0s",
                          rst_n ? "in the cycle after a block reset" : "after the first edge of a block reset",
                          core_side()));
    if (!rst_n && cycle > 0 && (apb.pready !== 1'b0 || pd_ready !== 1'b0))
      mon_error($sformatf("pready_o %b pd_ready_o %b in a block reset", apb.pready, pd_ready));
    if (!rst_n && rst_q == 1'b0 && cycle > 2 && (done !== 1'b0 || pass !== 1'b0 || irq !== 1'b0))
      mon_error($sformatf("done_o %b pass_o %b irq_o %b in a block reset", done, pass, irq));

    // Core taken only after a four-phase grant
    if (rst_n && rst_q && !at_mission() && !(cut_req === 1'b1 && granted))
      mon_error($sformatf("core side left its mission values without a grant: %0s", core_side()));
    if (rst_n && cut_req === 1'b1 && !req_q && ack_q !== 1'b0)
      mon_error("cut_req_o rose after a cycle with cut_ack_i high");
    if (cycle > 0 && done === 1'b1 && cut_req !== 1'b0) mon_error("done_o and cut_req_o high together");
    if (cycle > 0 && pass === 1'b1 && done !== 1'b1) mon_error("pass_o high without done_o");
    if (cycle > 0 && pd_ready === 1'b1 && (!DET_EN || done === 1'b1 || cut_rst_n === 1'b0))
      mon_error("pd_ready_o high outside the loop of a deterministic session");
    if (rst_n && cut_rst_n === 1'b0 && chain_si !== '0) mon_error("chain_si_o not zero in the core reset");

    // No pulse within the dead cycles after the latest scan enable edge
    if (pulse && scan_en === 1'b1 && since_rise < cfg_now.dead_post)
      mon_error($sformatf("pulse %0d cycles after scan_en_o rose, DEAD_POST %0d", since_rise,
                          cfg_now.dead_post));
    if (pulse && scan_en === 1'b0 && since_fall < cfg_now.dead_pre)
      mon_error($sformatf("pulse %0d cycles after scan_en_o fell, DEAD_PRE %0d", since_fall,
                          cfg_now.dead_pre));

    // Chain inputs held over every cycle of a shift
    if (pulse && scan_en === 1'b1 && test_mode === 1'b1) begin
      mon_shift_pulses++;
      if (si_held < cfg_now.shift_div)
        mon_error($sformatf("chain_si_o held %0d cycles at a shift pulse, SHIFT_DIV %0d", si_held,
                            cfg_now.shift_div));
    end
    if (pulse && scan_en === 1'b0 && test_mode === 1'b1 && cut_rst_n === 1'b1) mon_capture_pulses++;

    // Session timeline
    if (rst_n && cut_req === 1'b1 && !req_q) begin
      mon_req_rise <= cycle;
      mon_requests++;
    end
    if (rst_n && cut_req === 1'b1 && cut_ack === 1'b1 && !granted) mon_take <= cycle;
    if (rst_n && test_mode === 1'b1 && !core_on) begin
      core_on <= 1'b1;
      core_start <= cycle;
      mon_c0 <= cycle;
      mon_grants++;
      wave.delete();
    end
    if (core_on || (rst_n && test_mode === 1'b1)) begin
      if (cut_req === 1'b1) wave.push_back('{test_mode, cut_rst_n, cut_clk_en, scan_en});
      else begin
        core_on <= 1'b0;
        mon_release <= cycle;
      end
    end
    if (rst_n && req_q && cut_req === 1'b0) begin
      release_open <= 1'b1;
      mon_req_fall <= cycle;
    end
    if (rst_n && release_open && done_q !== 1'b1 && done === 1'b1) release_open <= 1'b0;
    if (rst_n && done === 1'b1 && !done_q) begin
      mon_done <= cycle;
      mon_ends++;
      if (req_q !== 1'b0 || ack_q !== 1'b0)
        mon_error("done_o rose without a cycle with cut_req_o and cut_ack_i low before it");
    end
    if (rst_n && rst_q && release_open && done_q !== 1'b1 && cut_req === 1'b0 && ack_q === 1'b0 &&
        req_q === 1'b0 && done !== 1'b1 && mon_release >= 0 && cycle > mon_release)
      mon_error("done_o did not rise in the cycle after a RELEASE cycle with cut_ack_i low");

    // Grant held from the cycle after the take until the request falls
    if (!rst_n || cut_req !== 1'b1) granted <= 1'b0;
    else if (cut_ack === 1'b1) granted <= 1'b1;

    if (!rst_n) begin
      core_on <= 1'b0;
      release_open <= 1'b0;
    end

    // Scan enable edges, chain input runs
    since_rise <= scan_en === 1'b1 && scan_en_q !== 1'b1 ? 1 : (since_rise < 1000 ? since_rise + 1 : 1000);
    since_fall <= scan_en === 1'b0 && scan_en_q !== 1'b0 ? 1 : (since_fall < 1000 ? since_fall + 1 : 1000);
    si_run <= si_held;

    rst_q <= rst_n;
    req_q <= cut_req;
    ack_q <= cut_ack;
    done_q <= done;
    scan_en_q <= scan_en;
    chain_si_q <= chain_si;
  end

  // Edge rules as concurrent assertions
  default clocking cb @(posedge clk);
  endclocking

  property p_reset_forced;
    !rst_n |-> !test_mode && cut_rst_n && cut_clk_en && !scan_en;
  endproperty

  property p_reset_mission;
    disable iff (cycle == 0) !rst_n && $past(!rst_n) |-> !cut_req && chain_si == '0;
  endproperty

  property p_after_reset_mission;
    rst_n && !$past(rst_n) |-> !cut_req && !test_mode && cut_rst_n && !scan_en && chain_si == '0;
  endproperty

  property p_request_rise;
    disable iff (!rst_n) $rose(cut_req) |-> $past(!cut_ack);
  endproperty

  property p_done_rise;
    disable iff (!rst_n) $rose(done) |-> $past(!cut_req && !cut_ack);
  endproperty

  property p_pass_done;
    disable iff (!rst_n || cycle == 0) pass |-> done;
  endproperty

  property p_test_mode_granted;
    disable iff (!rst_n) $rose(test_mode) |-> $past(cut_req && cut_ack);
  endproperty

  property p_ready_reset;
    disable iff (cycle == 0) !rst_n |-> !apb.pready && !pd_ready;
  endproperty

  a_reset_forced :
  assert property (p_reset_forced)
  else mon_error("assertion: a forced output not at its mission value in a block reset");
  a_reset_mission :
  assert property (p_reset_mission)
  else mon_error("assertion: core side not at mission values after the first edge of a block reset");
  a_after_reset_mission :
  assert property (p_after_reset_mission)
  else mon_error("assertion: core side not at mission values in the cycle after a block reset");
  a_request_rise :
  assert property (p_request_rise)
  else mon_error("assertion: cut_req_o rose after a cycle with cut_ack_i high");
  a_done_rise :
  assert property (p_done_rise)
  else mon_error("assertion: done_o rose without a RELEASE cycle with cut_ack_i low before it");
  a_pass_done :
  assert property (p_pass_done)
  else mon_error("assertion: pass_o high without done_o");
  a_test_mode_granted :
  assert property (p_test_mode_granted)
  else mon_error("assertion: test_mode_o rose without a take of the acknowledge");
  a_ready_reset :
  assert property (p_ready_reset)
  else mon_error("assertion: pready_o or pd_ready_o high in a block reset");

  // Interrupt line against the enabled status bits the tests expect
  logic [6:0] irq_status_shadow = '0;
  logic [6:0] irq_enable_shadow = '0;
  bit irq_known = 1'b0;
  int expected_result = -1;
  bit irq_wrong;
  bit irq_wrong_q = 1'b0;

  // The status bit is set, and irq_o follows, one cycle after done_o rises
  bit done_rose_q = 1'b0;

  always @(posedge clk) begin
    if (rst_n && done_rose_q && expected_result > 0)
      irq_status_shadow[expected_result-1] = 1'b1;
    done_rose_q <= rst_n && done === 1'b1 && !done_q;
    irq_wrong = rst_n && rst_q && irq_known && irq !== |(irq_status_shadow & irq_enable_shadow);
    if (irq_wrong && !irq_wrong_q)
      mon_error($sformatf("irq_o %b with IRQ_STATUS %07b and IRQ_ENABLE %07b expected", irq,
                          irq_status_shadow, irq_enable_shadow));
    irq_wrong_q <= irq_wrong;
  end

  // Abort pin in one absolute cycle or one session cycle
  longint abort_abs = -1;
  longint abort_session = -1;
  bit abort_hold = 1'b0;

  always @(negedge clk) begin
    abort = abort_hold || (abort_abs >= 0 && cycle == abort_abs) ||
        (abort_session >= 0 && session_cycle == abort_session);
  end

  // Register offsets on the 16-bit host bus
  function automatic logic [15:0] reg_at(logic [11:0] offset, int unsigned word = 0);
    return 16'(offset) + 16'(4 * word);
  endfunction

  // Wait whole cycles, ending just after a falling edge
  task automatic wait_cycles(int unsigned count);
    /* verilator no_inline_task */
    repeat (count) @(negedge clk);
    host.align();
  endtask

  // Session fields as the registers hold them
  function automatic obl_session_t held(obl_session_t s);
    obl_session_t h = s;
    h.capture = s.capture & 32'h7;
    h.dead_pre = s.dead_pre & 32'hF;
    h.dead_post = s.dead_post & 32'hF;
    h.shift_div = s.shift_div & 32'h1F;
    h.init_steps = s.init_steps & 32'hF;
    h.shift_len = s.shift_len & 32'h1FFF;
    h.patterns = s.patterns & 32'h1FF_FFFF;
    h.interval = s.interval & 32'h1FF_FFFF;
    h.settle = s.settle & 32'hFF;
    h.reset_cycles = s.reset_cycles & 32'hFF;
    h.ack_timeout = s.ack_timeout & 32'hFFFF;
    h.stream_timeout = s.stream_timeout & 32'hFFFF;
    h.seed = s.seed & width_mask(RING_W);
    return h;
  endfunction

  function automatic logic [31:0] cfg_word(obl_session_t s);
    logic [31:0] word = '0;
    word[0] = s.mode;
    word[1] = s.stop_on_fail;
    word[6:4] = 3'(s.capture);
    word[11:8] = 4'(s.dead_pre);
    word[15:12] = 4'(s.dead_post);
    word[20:16] = 5'(s.shift_div);
    word[27:24] = 4'(s.init_steps);
    return word;
  endfunction

  function automatic logic [31:0] timing_word(obl_session_t s);
    return {16'(s.ack_timeout), 8'(s.reset_cycles), 8'(s.settle)};
  endfunction

  // Write the session registers and the seed
  task automatic write_session(obl_session_t s, bit expect_err = 1'b0);
    /* verilator no_inline_task */
    host.write(reg_at(OBL_REG_CFG), cfg_word(s), expect_err);
    host.write(reg_at(OBL_REG_SHIFT_LEN), 32'(s.shift_len), expect_err);
    host.write(reg_at(OBL_REG_PATTERNS), 32'(s.patterns), expect_err);
    host.write(reg_at(OBL_REG_INTERVAL), 32'(s.interval), expect_err);
    host.write(reg_at(OBL_REG_TIMING), timing_word(s), expect_err);
    host.write(reg_at(OBL_REG_STREAM_TIMEOUT), 32'(s.stream_timeout), expect_err);
    for (int unsigned w = 0; w < SEED_WORDS; w++)
      host.write(reg_at(OBL_REG_SEED, w), s.seed[32*w+:32], expect_err);
    if (!expect_err) cfg_now = held(s);
  endtask

  // Expected signatures, the slots past the list get random values
  task automatic write_sigs(obl_vec_t sigs[]);
    /* verilator no_inline_task */
    for (int unsigned j = 0; j < NUM_SIGS; j++) begin
      obl_vec_t value = j < sigs.size() ? sigs[j] : {$urandom, $urandom, $urandom, $urandom};
      for (int unsigned w = 0; w < MISR_WORDS; w++)
        host.write(reg_at(OBL_REG_EXP_SIG, 4 * j + w), value[32*w+:32]);
    end
  endtask

  task automatic write_mask(bit mask[]);
    /* verilator no_inline_task */
    for (int unsigned w = 0; w < MASK_WORDS; w++) begin
      logic [31:0] word = '0;
      for (int unsigned b = 0; b < 32; b++)
        if (32 * w + b < NUM_CHAINS && 32 * w + b < mask.size()) word[b] = mask[32*w+b];
      host.write(reg_at(OBL_REG_MASK, w), word);
    end
  endtask

  function automatic void no_mask(ref bit mask[]);
    mask = new[NUM_CHAINS];
    foreach (mask[c]) mask[c] = 1'b0;
  endfunction

  // Core netlist shared by the core model and the reference model
  function automatic obl_core_cfg_t core_of(int unsigned seed, int unsigned unknown_sources = 0,
                                            int unsigned se_delay = SE_DELAY);
    obl_core_cfg_t c = default_core(NUM_CHAINS, CHAIN_LEN);
    c.seed = seed;
    c.unknown_sources = unknown_sources;
    c.se_delay = se_delay;
    return c;
  endfunction

  function automatic void setup_core(obl_core_cfg_t c);
    netlist = new(c);
    u_core.set_netlist(netlist);
    u_core.clear_counts();
  endfunction

  // Session on the model, pseudo-random, with a static mask
  function automatic void model_session(obl_session_t s, bit mask[]);
    model.set_session(held(s));
    model.set_static_mask(mask);
  endfunction

  // Random channel bits and optional masks for every record
  function automatic void model_records(bit with_masks, bit mask_rule[] = '{});
    for (int unsigned k = 0; k < model.cfg.patterns; k++) begin
      obl_chan_t bits[];
      bit mask[];
      bits = new[model.steps()];
      foreach (bits[s]) bits[s] = obl_chan_t'($urandom) & ((obl_chan_t'(1) << NUM_INPUTS) - 1);
      mask = new[NUM_CHAINS];
      foreach (mask[c]) mask[c] = c < mask_rule.size() && mask_rule[c] ? 1'b1 : ($urandom % 5 == 0);
      model.set_record(k, bits, with_masks, mask);
    end
  endfunction

  // Queue every record at the steady rate: record 0 from the first REQUEST cycle, record k from
  // the first cycle of the load of pattern k - 1
  function automatic void queue_records(bit steady = 1'b1, int unsigned first = 0);
    for (int unsigned k = first; k < model.cfg.patterns; k++) begin
      logic [31:0] words[$];
      model.record(k, words);
      if (!steady) src.push_record(k, words, obm_lbist_stream_src::REL_NOW);
      else if (k == 0) src.push_record(k, words, obm_lbist_stream_src::REL_REQUEST);
      else src.push_record(k, words, obm_lbist_stream_src::REL_SESSION, model.load_start(k - 1));
    end
  endfunction

  function automatic int unsigned session_words();
    int unsigned total = 0;
    for (int unsigned k = 0; k < model.cfg.patterns; k++)
      total += model.record_words(model.rec_has_mask[k]);
    return total;
  endfunction

  // Starts: a rising start_i, or the CTRL.START strobe in the cycle after the write
  longint start_cycle = -1;
  int unsigned grants_at_start = 0;
  int unsigned requests_at_start = 0;

  function automatic void note_start();
    grants_at_start = mon_grants;
    requests_at_start = mon_requests;
    u_core.clear_loads();
  endfunction

  task automatic start_by_pin();
    /* verilator no_inline_task */
    @(negedge clk);
    note_start();
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    host.align();
  endtask

  task automatic start_by_ctrl();
    /* verilator no_inline_task */
    note_start();
    host.write(reg_at(OBL_REG_CTRL), 32'h1);
    start_cycle = cycle;
  endtask

  task automatic abort_by_ctrl();
    /* verilator no_inline_task */
    host.write(reg_at(OBL_REG_CTRL), 32'h2);
  endtask

  task automatic start_session(bit by_pin);
    /* verilator no_inline_task */
    if (by_pin) start_by_pin();
    else start_by_ctrl();
  endtask

  // Wait for done_o to rise, counting from a given number of ends when it may have risen already
  task automatic wait_done(longint limit = 2000000, int ends_before = -1);
    /* verilator no_inline_task */
    int unsigned ends = ends_before >= 0 ? ends_before : mon_ends;
    longint deadline = cycle + limit;
    while (mon_ends == ends && cycle < deadline) @(negedge clk);
    host.align();
    if (mon_ends == ends) error($sformatf("done_o did not rise within %0d cycles", limit));
  endtask

  // Registers a session leaves
  task automatic read_outcome(output obl_outcome_t o, output logic [31:0] status);
    /* verilator no_inline_task */
    logic [31:0] data;
    host.read(reg_at(OBL_REG_STATUS), status);
    o.result = status[10:8];
    host.read(reg_at(OBL_REG_APPLIED), data);
    o.applied = data;
    host.read(reg_at(OBL_REG_CYCLES), data);
    o.cycles = longint'(data);
    host.read(reg_at(OBL_REG_CHECKPOINTS), data);
    o.compared = data[4:0];
    o.failed = data[12:8];
    o.first = data[20:16];
    if (data[31:21] != 0 || data[15:13] != 0 || data[7:5] != 0)
      error($sformatf("CHECKPOINTS reads %08h, unlisted bits set", data));
    o.fail_sig = '0;
    for (int unsigned w = 0; w < MISR_WORDS; w++) begin
      host.read(reg_at(OBL_REG_FAIL_SIG, w), data);
      o.fail_sig[32*w+:32] = data;
    end
  endtask

  function automatic string result_name(int unsigned result);
    case (result)
      RES_NONE: return "NONE";
      RES_PASSED: return "PASSED";
      RES_FAILED: return "FAILED";
      RES_ABORTED: return "ABORTED";
      RES_CONFIG_ERROR: return "CONFIG_ERROR";
      RES_ACK_TIMEOUT: return "ACK_TIMEOUT";
      RES_ACK_LOST: return "ACK_LOST";
      RES_STREAM_ERROR: return "STREAM_ERROR";
      default: return $sformatf("code %0d", result);
    endcase
  endfunction

  function automatic string outcome_text(obl_outcome_t o);
    return $sformatf("%0s, APPLIED %0d, CYCLES %0d, COMPARED %0d, FAILED %0d, FIRST %0d, FAIL_SIG %h",
                     result_name(o.result), o.applied, o.cycles, o.compared, o.failed, o.first,
                     o.fail_sig & width_mask(MISR_W));
  endfunction

  // Outcomes the model predicts
  function automatic obl_outcome_t outcome_none(int unsigned result);
    obl_outcome_t o;
    o.result = result;
    o.cycles = 0;
    o.applied = 0;
    o.compared = 0;
    o.failed = 0;
    o.first = 0;
    o.fail_sig = '0;
    return o;
  endfunction

  function automatic obl_outcome_t outcome_pass();
    return model.outcome(model.sig, model.sig);
  endfunction

  // Checkpoints compared up to and including a cycle
  function automatic int unsigned compared_by(longint a);
    int unsigned count = 0;
    for (int unsigned j = 0; j < model.checkpoints(); j++)
      if (model.checkpoint_end(j) + 2 <= a) count++;
    return count;
  endfunction

  // An abort, a stream error or a stop sampled in SETTLE or LOOP in session cycle a
  function automatic obl_outcome_t outcome_stopped(int unsigned result, longint a);
    obl_outcome_t o = outcome_none(result);
    o.cycles = model.abort_cycles(a);
    o.applied = model.applied_by(a);
    o.compared = compared_by(a);
    return o;
  endfunction

  // Acknowledge lost in session cycle a, with an abort before it or none
  function automatic obl_outcome_t outcome_lost(longint a, longint aborted_at = -1);
    obl_outcome_t o = outcome_none(RES_ACK_LOST);
    longint last = aborted_at >= 0 && aborted_at < a ? aborted_at : a;
    o.cycles = model.lost_cycles(a, aborted_at);
    o.applied = model.applied_by(last);
    o.compared = compared_by(last);
    return o;
  endfunction

  // Counters and interrupt status the tests expect
  obl_outcome_t last_seen;
  longint unsigned sessions_expected = 0;
  longint unsigned fails_expected = 0;
  longint unsigned aborts_expected = 0;

  // Read every register a session leaves and check it against the expected outcome
  task automatic check_end(obl_outcome_t exp, string what);
    /* verilator no_inline_task */
    obl_outcome_t seen;
    logic [31:0] status;
    logic [31:0] data;
    bit reset_expected;
    bit bad = 1'b0;
    checks++;
    read_outcome(seen, status);
    last_seen = seen;
    exp.fail_sig &= width_mask(MISR_W);
    seen.fail_sig &= width_mask(MISR_W);
    if (seen.result != exp.result || seen.applied != exp.applied || seen.cycles != exp.cycles ||
        seen.compared != exp.compared || seen.failed != exp.failed ||
        (exp.failed != 0 && (seen.first != exp.first || seen.fail_sig != exp.fail_sig)) ||
        (exp.failed == 0 && seen.fail_sig != 0)) begin
      error($sformatf("%0s: expected %0s", what, outcome_text(exp)));
      error($sformatf("%0s: seen     %0s", what, outcome_text(seen)));
      bad = 1'b1;
    end
    if (status[0] !== 1'b0 || status[1] !== 1'b1 || status[2] !== (exp.result == RES_PASSED) ||
        status[6:4] !== 3'd0 || (status & ~32'h0000_0777) != 0)
      error($sformatf("%0s: STATUS reads %08h after the end", what, status));
    if (done !== 1'b1 || pass !== (exp.result == RES_PASSED))
      error($sformatf("%0s: done_o %b pass_o %b after a session ending %0s", what, done, pass,
                      result_name(exp.result)));

    // Counters and interrupt status
    sessions_expected++;
    if (exp.result == RES_FAILED) fails_expected++;
    if (exp.result == RES_ABORTED) aborts_expected++;
    host.check(reg_at(OBL_REG_SESSIONS), 32'(sessions_expected), '1, "SESSIONS");
    host.check(reg_at(OBL_REG_FAILS), 32'(fails_expected), '1, "FAILS");
    host.check(reg_at(OBL_REG_ABORTS), 32'(aborts_expected), '1, "ABORTS");
    if (exp.result != RES_NONE) irq_status_shadow[exp.result-1] = 1'b1;
    host.check(reg_at(OBL_REG_IRQ_STATUS), 32'(irq_status_shadow), '1, "IRQ_STATUS");

    // Timeline the ports showed
    if (exp.cycles == 0) begin
      if (mon_grants != grants_at_start)
        error($sformatf("%0s: the core was taken by a session that should never reach SETTLE", what));
    end else begin
      if (mon_grants != grants_at_start + 1)
        error($sformatf("%0s: %0d grants seen, 1 expected", what, mon_grants - grants_at_start));
      else if (mon_release - mon_c0 != exp.cycles)
        error($sformatf("%0s: cut_req_o fell %0d cycles after test_mode_o rose, CYCLES %0d expected",
                        what, mon_release - mon_c0, exp.cycles));
      if (mon_c0 != mon_take + 1)
        error($sformatf("%0s: cycle 0 at %0d, the acknowledge was taken at %0d", what, mon_c0,
                        mon_take));
    end
    if (exp.result == RES_CONFIG_ERROR && mon_requests != requests_at_start)
      error($sformatf("%0s: a request after a configuration error", what));

    // Core reset at the end, unless the acknowledge was lost
    reset_expected = exp.cycles != 0 && exp.result != RES_ACK_LOST;
    if (reset_expected && !u_core.last_release_reset)
      error($sformatf("%0s: the core was released without its reset", what));
    if (reset_expected && !u_core.at_reset())
      error($sformatf("%0s: a core flop is not at its reset value after the session", what));
    if (u_core.mixed_pulses != 0)
      error($sformatf("%0s: %0d pulses met flops with shift and capture at once", what,
                      u_core.mixed_pulses));
    if (u_core.errors != 0) error($sformatf("%0s: %0d core model errors", what, u_core.errors));
    u_core.errors = 0;

    // The system resets a core it lost
    if (exp.result == RES_ACK_LOST) core_reset_by_system();
    progress($sformatf("%0s: %0s%0s", what, outcome_text(seen), bad ? " MISMATCH" : ""));
  endtask

  // Loads the core saw against the model's stimulus
  function automatic void check_loads(string what, int unsigned count);
    string diff;
    int unsigned bad;
    if (u_core.num_loads() != count)
      error($sformatf("%0s: %0d loads reached a capture, %0d expected", what, u_core.num_loads(),
                      count));
    bad = u_core.compare_loads(model, 0, count < u_core.num_loads() ? count : u_core.num_loads(),
                               diff);
    if (bad != 0) error($sformatf("%0s: %0d loads differ from the model, first %0s", what, bad, diff));
    checks++;
  endfunction

  // Pattern period and load positions against the formula, for a session without waits
  function automatic void check_periods(string what);
    for (int unsigned k = 0; k < u_core.num_loads(); k++) begin
      longint expected = mon_c0 + model.first_capture(k);
      if (u_core.load_cycle(k) != expected) begin
        error($sformatf("%0s: first capture of pattern %0d in cycle %0d, %0d expected (period %0d)",
                        what, k, u_core.load_cycle(k) - mon_c0, model.first_capture(k),
                        model.period()));
        break;
      end
    end
  endfunction

  // Core-side waveform of a session: STOP from stop_start, and steps waiting in the cycles from
  // wait_from on, wait_len of them
  function automatic wave_t wave_loop(obl_session_t s, longint t);
    longint init = s.mode ? longint'(s.init_steps) * s.shift_div : 0;
    longint load = longint'(s.shift_len) * s.shift_div;
    longint period = init + load + s.dead_pre + s.capture + s.dead_post;
    longint u = t - s.settle;
    longint r = u % period;
    if (t < s.settle) return '{1'b1, 1'b1, 1'b0, 1'b1};
    if (u >= longint'(s.patterns) * period) begin
      r = u - longint'(s.patterns) * period;
      return '{1'b1, 1'b1, (r % s.shift_div) == s.shift_div - 1, 1'b1};
    end
    if (r < init) return '{1'b1, 1'b1, 1'b0, 1'b1};
    if (r < init + load) return '{1'b1, 1'b1, ((r - init) % s.shift_div) == s.shift_div - 1, 1'b1};
    if (r < init + load + s.dead_pre) return '{1'b1, 1'b1, 1'b0, 1'b0};
    if (r < init + load + s.dead_pre + s.capture) return '{1'b1, 1'b1, 1'b1, 1'b0};
    return '{1'b1, 1'b1, 1'b0, 1'b1};
  endfunction

  function automatic wave_t wave_at(obl_session_t s, longint t, longint stop_start,
                                    longint wait_from, longint wait_len);
    longint r = t - stop_start;
    if (t >= stop_start) begin
      if (r < s.dead_pre) return '{1'b1, 1'b1, 1'b0, 1'b0};
      if (r < s.dead_pre + s.reset_cycles) return '{1'b1, 1'b0, 1'b1, 1'b0};
      return '{1'b0, 1'b0, 1'b1, 1'b0};
    end
    if (wait_from >= 0 && t >= wait_from && t < wait_from + wait_len) begin
      wave_t held_step = wave_loop(s, wait_from);
      held_step.clk_en = 1'b0;
      return held_step;
    end
    if (wait_from >= 0 && t >= wait_from + wait_len) return wave_loop(s, t - wait_len);
    return wave_loop(s, t);
  endfunction

  function automatic void check_wave(string what, longint stop_start = -1, longint wait_from = -1,
                                     longint wait_len = 0);
    obl_session_t s = model.cfg;
    longint loop_end = model.loop_end() + (wait_from >= 0 ? wait_len : 0);
    if (stop_start < 0 || stop_start > loop_end) stop_start = loop_end;
    checks++;
    foreach (wave[t]) begin
      wave_t expected = wave_at(s, t, stop_start, wait_from, wait_len);
      if (wave[t] !== expected) begin
        error($sformatf("%0s: session cycle %0d test_mode/cut_rst_no/cut_clk_en/scan_en %04b, %04b expected",
                        what, t, wave[t], expected));
        break;
      end
    end
  endfunction

  // The system's own core reset, a few mission pulses with the reset low
  task automatic core_reset_by_system();
    /* verilator no_inline_task */
    @(negedge clk);
    sys_core_rst_n = 1'b0;
    repeat (3) @(negedge clk);
    sys_core_rst_n = 1'b1;
    host.align();
    if (!u_core.at_reset()) error("core not at its reset state after the system's reset");
  endtask

  // Block reset from a falling edge, with the system resetting the core
  task automatic block_reset(int unsigned cycles = 3);
    /* verilator no_inline_task */
    @(negedge clk);
    reset_now(cycles);
  endtask

  // Block reset from this falling edge; the system resets the core from the next one
  task automatic reset_now(int unsigned cycles = 3);
    /* verilator no_inline_task */
    rst_n = 1'b0;
    sys.clear();
    @(negedge clk);
    sys_core_rst_n = 1'b0;
    repeat (cycles - 1) @(negedge clk);
    rst_n = 1'b1;
    fork
      begin
        @(negedge clk);
        sys_core_rst_n = 1'b1;
      end
    join_none
    host.align();
    cfg_now = held(default_session());
    irq_status_shadow = '0;
    irq_enable_shadow = '0;
    sessions_expected = 0;
    fails_expected = 0;
    aborts_expected = 0;
  endtask

  // Session on the pseudo-random model: configure, expect the model's signatures
  task automatic program_pr(obl_session_t s, bit mask[]);
    /* verilator no_inline_task */
    model_session(s, mask);
    model.run(netlist);
    write_session(s);
    write_mask(mask);
    write_sigs(model.sig);
  endtask

  // Deterministic session: records on the model, configure, expect the model's signatures
  task automatic program_det(obl_session_t s, bit with_masks, bit mask[], bit rule[] = '{});
    /* verilator no_inline_task */
    s.mode = 1'b1;
    model_session(s, mask);
    model_records(with_masks, rule);
    model.run(netlist);
    write_session(s);
    write_mask(mask);
    write_sigs(model.sig);
  endtask

  function automatic void finish_test();
    int unsigned total = errors + host.errors + sys.errors + src.errors + mon_errors + u_core.errors;
    $display("%s: %0d sessions checked, %0d checks, %0d grants, %0d shift and %0d capture pulses seen",
             test_name, sessions_expected, checks, mon_grants, mon_shift_pulses, mon_capture_pulses);
    $display("%s: %0d checks failed (testbench %0d, APB %0d, system %0d, stream %0d, monitor %0d, core %0d)",
             test_name, total, errors, host.errors, sys.errors, src.errors, mon_errors, u_core.errors);
    if (total == 0 && checks != 0) $display("TEST PASSED");
    else if (total == 0) $display("TEST FAILED: %s ran no check", test_name);
    else $display("TEST FAILED: %s, %0d errors", test_name, total);
    $finish;
  endfunction

  `include "obm_lbist_tests.svh"
  `include "obm_lbist_targets.svh"
  `include "obm_lbist_probes.svh"

  // Watchdog
  initial begin
    longint limit = 2000000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("TEST FAILED: %s watchdog at cycle %0d", test_name, cycle);
    $finish;
  end

  initial begin
    host = new(apb, HALF, "apb");
    host.idle();
    sys = new(sys_bus, "sys");
    src = new(pd_bus, HALF, "stream");
    model = new(NUM_CHAINS, RING_W, MISR_W, NUM_INPUTS, NUM_SIGS);
    cfg_now = default_session();
    if (!$value$plusargs("test=%s", test_name)) test_name = "pr_pass";
    $display("%s: %0d chains, MAX_SHIFT %0d, ring %0d, MISR %0d, %0d inputs, %0d signatures, DET_EN %0d%0s",
             test_name, NUM_CHAINS, MAX_SHIFT, RING_W, MISR_W, NUM_INPUTS, NUM_SIGS, DET_EN,
             POST_BUILD ? ", power-on signatures of the model" : "");
    fork
      sys.run();
      src.run();
    join_none

    // The core model builds its default netlist at time 0, the tests replace it after
    #1;
    run_test(test_name);
    finish_test();
  end

endmodule
