// Gate-level test of the logic BIST block

`timescale 1ns / 1ps

`include "obm_apb_host.svh"
`include "obm_lbist_sys_agent.svh"
`include "obm_lbist_stream_src.svh"

module obm_gl_lbist_tb;
  import obm_lbist_ref_pkg::*;

  // Build of obm_lbist_top in the layout
  localparam int unsigned NUM_CHAINS = 256;
  localparam int unsigned MAX_SHIFT = 1024;
  localparam int unsigned RING_W = 64;
  localparam int unsigned MISR_W = 64;
  localparam int unsigned NUM_INPUTS = 8;
  localparam int unsigned NUM_SIGS = 8;
  localparam bit DET_EN = 1'b1;

  localparam int unsigned HALF = 5;
  localparam int unsigned SEED_WORDS = RING_W / 32;
  localparam int unsigned MISR_WORDS = MISR_W / 32;
  localparam int unsigned MASK_WORDS = (NUM_CHAINS + 31) / 32;
  localparam logic [31:0] ID_VALUE = 32'h4F42_4C31;
  localparam logic [31:0] CAPS0_VALUE = {
    3'd0, 5'(NUM_SIGS), 3'd0, 5'(NUM_INPUTS), DET_EN, 5'd0, 10'(NUM_CHAINS)
  };
  localparam logic [31:0] CAPS1_VALUE = {8'(MISR_W), 8'(RING_W), 3'd0, 13'(MAX_SHIFT)};

  // Core of 256 chains of 8 to 16 flops, scan enable up to two cycles late
  localparam int unsigned CHAIN_LEN = 16;
  localparam int unsigned SE_DELAY = 2;
  localparam int unsigned CORE_SEED = 41;
  localparam int unsigned STIM_SEED = 43;
  localparam int unsigned FAULT_TRIES = 2000;
  localparam int unsigned STALL_SEED = 47;

  // Deterministic sessions: records at the steady rate up to STEADY_RECORDS, then a stalling source
  localparam int unsigned DET_PATTERNS = 12;
  localparam int unsigned STEADY_RECORDS = 6;
  localparam int unsigned STALL_PER_MILLE = 600;

  // Clock, reset and cycle count
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;
  string  phase = "reset";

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

  // Select the layout's parameters when the RTL stands in for the netlist
`ifdef OBM_GL_RTL
  defparam dut.NUM_CHAINS = NUM_CHAINS;
  defparam dut.MAX_SHIFT = MAX_SHIFT;
  defparam dut.RING_W = RING_W;
  defparam dut.MISR_W = MISR_W;
  defparam dut.NUM_INPUTS = NUM_INPUTS;
  defparam dut.NUM_SIGS = NUM_SIGS;
  defparam dut.DET_EN = DET_EN;
`endif

  obm_lbist_top dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .psel_i      (apb.psel),
      .penable_i   (apb.penable),
      .pwrite_i    (apb.pwrite),
      .paddr_i     (apb.paddr[11:0]),
      .pwdata_i    (apb.pwdata),
      .pstrb_i     (apb.pstrb),
      .pprot_i     (apb.pprot),
      .prdata_o    (apb.prdata),
      .pready_o    (apb.pready),
      .pslverr_o   (apb.pslverr),
      .irq_o       (irq),
      .start_i     (start),
      .abort_i     (abort),
      .done_o      (done),
      .pass_o      (pass),
      .cut_req_o   (cut_req),
      .cut_ack_i   (cut_ack),
      .test_mode_o (test_mode),
      .cut_rst_no  (cut_rst_n),
      .cut_clk_en_o(cut_clk_en),
      .scan_en_o   (scan_en),
      .chain_si_o  (chain_si),
      .chain_so_i  (chain_so),
      .pd_valid_i  (pd_valid),
      .pd_ready_o  (pd_ready),
      .pd_data_i   (pd_data)
  );

  obm_lbist_core #(
      .NUM_CHAINS(NUM_CHAINS),
      .CHAIN_LEN (CHAIN_LEN),
      .SE_DELAY  (SE_DELAY)
  ) u_core (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cut_req_i   (cut_req),
      .cut_ack_i   (cut_ack),
      .test_mode_i (test_mode),
      .cut_rst_ni  (cut_rst_n),
      .cut_clk_en_i(cut_clk_en),
      .scan_en_i   (scan_en),
      .chain_si_i  (chain_si),
      .chain_so_o  (chain_so)
  );

  assign sys_bus.rst_n = rst_n;
  assign sys_bus.cut_req = cut_req;
  assign sys_bus.test_mode = test_mode;
  assign sys_bus.session_cycle = -1;
  assign cut_ack = sys_bus.cut_ack;

  // Results
  int unsigned errors = 0;
  int unsigned checks = 0;
  int unsigned core_errors = 0;

  function automatic void error(string text);
    errors++;
    if (errors <= 40) $display("[%0d] ERROR (%s): %s", cycle, phase, text);
    obm_tb_pkg::stop_at_error("TEST FAILED: stopped at the first error");
  endfunction

  function automatic void check(bit ok, string text);
    checks++;
    if (!ok) error(text);
  endfunction

  // Flush each line, so that a long gate-level run shows its progress through a pipe
  function automatic void progress(string text);
    $display("[%0d] %s", cycle, text);
    $fflush;
  endfunction

  // Random words on the stream port, which no pseudo-random session may take
  obl_rng noise;
  logic noise_valid = 1'b0;
  logic [31:0] noise_data = '0;

  always @(negedge clk) begin
    if (noise != null) begin
      noise_valid = noise.coin();
      noise_data  = noise.next();
    end
  end

  // Stream source of the block testbench once the deterministic sessions begin
  obm_lbist_stream_src src;
  logic stream_on = 1'b0;
  longint session_cycle;

  assign pd_valid = stream_on ? pd_bus.valid : noise_valid;
  assign pd_data = stream_on ? pd_bus.data : noise_data;
  assign pd_bus.rst_n = rst_n;
  assign pd_bus.ready = pd_ready;
  assign pd_bus.cut_req = cut_req;
  assign pd_bus.cycle = cycle;
  assign pd_bus.session_cycle = session_cycle;

  // Session the monitor expects, and the session cycle of the first STOP cycle (-1 after the loop)
  obl_session_t plan;
  longint plan_stop = -1;
  longint plan_cycles = 0;

  // Cycles in which a deterministic step waited for the stream, in all and per pattern
  longint plan_waits = 0;
  int unsigned waits_of[];

  // Record whose header is wrong, and the cycle in which the block took that header
  int bad_record = -1;
  longint bad_take = -1;

  // Timeline seen on the ports
  longint start_cycle = -1;
  longint req_rise = -1;
  longint take_at = -1;
  longint c0 = -1;
  longint release_at = -1;
  longint ack_low_at = -1;
  longint done_rise = -1;
  longint done_fall = -1;
  longint irq_rise = -1;
  int unsigned requests = 0;
  int unsigned wave_errors = 0;

  typedef struct packed {
    logic test_mode;
    logic rst_n;
    logic clk_en;
    logic scan_en;
  } wave_t;

  localparam wave_t WAVE_WAIT = '{1'b1, 1'b1, 1'b0, 1'b1};
  localparam wave_t WAVE_SHIFT = '{1'b1, 1'b1, 1'b1, 1'b1};

  // Core-side waveform from the interface specification, with the waits seen so far. Session
  // cycle t is nominal cycle t - plan_waits until an abort, which counts in session cycles.
  function automatic wave_t wave_expected(longint t);
    longint init = plan.mode ? longint'(plan.init_steps) * plan.shift_div : 0;
    longint load = longint'(plan.shift_len) * plan.shift_div;
    longint period = init + load + plan.dead_pre + plan.capture + plan.dead_post;
    longint loop_end = plan.settle + longint'(plan.patterns) * period + load;
    longint n = t - plan_waits;
    longint r = -1;
    if (plan_stop >= 0 && t >= plan_stop) r = t - plan_stop;
    else if (plan_stop < 0 && n >= loop_end) r = n - loop_end;
    if (r >= 0) begin
      if (r < plan.dead_pre) return '{1'b1, 1'b1, 1'b0, 1'b0};
      if (r < plan.dead_pre + plan.reset_cycles) return '{1'b1, 1'b0, 1'b1, 1'b0};
      return '{1'b0, 1'b0, 1'b1, 1'b0};
    end
    if (n < plan.settle) return '{1'b1, 1'b1, 1'b0, 1'b1};
    r = n - plan.settle;
    if (r >= longint'(plan.patterns) * period) begin
      r -= longint'(plan.patterns) * period;
      return '{1'b1, 1'b1, (r % plan.shift_div) == plan.shift_div - 1, 1'b1};
    end
    r = r % period;
    if (r < init) return '{1'b1, 1'b1, 1'b0, 1'b1};
    r -= init;
    if (r < load) return '{1'b1, 1'b1, (r % plan.shift_div) == plan.shift_div - 1, 1'b1};
    r -= load;
    if (r < plan.dead_pre) return '{1'b1, 1'b1, 1'b0, 1'b0};
    r -= plan.dead_pre;
    if (r < plan.capture) return '{1'b1, 1'b1, 1'b1, 1'b0};
    return '{1'b1, 1'b1, 1'b0, 1'b1};
  endfunction

  // Pattern whose load holds nominal cycle n of a deterministic session, -1 outside the loads
  function automatic int load_pattern(longint n);
    longint init = longint'(plan.init_steps) * plan.shift_div;
    longint load = longint'(plan.shift_len) * plan.shift_div;
    longint period = init + load + plan.dead_pre + plan.capture + plan.dead_post;
    longint r = n - plan.settle;
    if (!plan.mode || r < 0 || r >= longint'(plan.patterns) * period) return -1;
    if (r % period < init || r % period >= init + load) return -1;
    return int'(r / period);
  endfunction

  // Last cycle of a session in which cut_req_o may be high
  function automatic longint plan_limit();
    return plan_stop >= 0 ? plan_cycles : plan_cycles + plan_waits;
  endfunction

  function automatic string core_side();
    return $sformatf(
        "cut_req_o %b test_mode_o %b cut_rst_no %b cut_clk_en_o %b scan_en_o %b chain_si_o %0s",
        cut_req,
        test_mode,
        cut_rst_n,
        cut_clk_en,
        scan_en,
        chain_si === '0 ? "0" : "not 0"
    );
  endfunction

  function automatic bit at_mission();
    return test_mode === 1'b0 && cut_rst_n === 1'b1 && cut_clk_en === 1'b1 && scan_en === 1'b0 &&
        chain_si === '0;
  endfunction

  function automatic void wave_error(string text);
    wave_errors++;
    if (wave_errors <= 10) error(text);
  endfunction

  // Core side, handshake and end of session, every cycle
  logic in_session = 1'b0;
  logic rst_q = 1'b0;
  logic req_q = 1'b0;
  logic done_q = 1'b0;
  logic irq_q = 1'b0;

  // pd_ready_o of every cycle from ready_base on while a deterministic session is watched
  logic ready_watch = 1'b0;
  logic ready_log[$];
  longint ready_base = 0;

  assign session_cycle = in_session ? cycle - c0 : (test_mode === 1'b1 ? 0 : -1);

  always @(posedge clk) begin
    wave_t  seen;
    wave_t  expected;
    longint t;
    int     k;
    seen = '{test_mode, cut_rst_n, cut_clk_en, scan_en};

    if (ready_watch) ready_log.push_back(pd_ready);
    else if (cycle > 0 && pd_ready !== 1'b0)
      wave_error($sformatf("pd_ready_o %b outside a deterministic session", pd_ready));
    if (cycle > 0 && pass === 1'b1 && done !== 1'b1) wave_error("pass_o high without done_o");
    if (cycle > 0 && done === 1'b1 && cut_req !== 1'b0) wave_error("done_o and cut_req_o high");

    if (rst_n && rst_q) begin
      // Handshake
      if (cut_req === 1'b1 && !req_q) begin
        req_rise = cycle;
        requests++;
      end
      if (take_at < 0 && cut_req === 1'b1 && cut_ack === 1'b1) take_at = cycle;
      if (!in_session && test_mode === 1'b1) begin
        in_session = 1'b1;
        c0 = cycle;
      end

      // A wrong header is sampled as an abort in the cycle after its take
      if (bad_record >= 0 && bad_take < 0 && src.taken.size() != 0 &&
          src.taken[$].record == bad_record && src.taken[$].index == 0) begin
        bad_take = src.taken[$].cycle;
        if (c0 < 0) wave_error("the wrong header was taken before session cycle 0");
        else begin
          plan_stop = bad_take + 2 - c0;
          plan_cycles = spec_stopped_cycles(plan, plan_stop - 1);
        end
      end

      // Session cycles against the timeline, mission values from the first RELEASE cycle
      if (in_session) begin
        t = cycle - c0;
        if (cut_req !== 1'b1) begin
          in_session = 1'b0;
          release_at = cycle;
          if (!at_mission())
            wave_error($sformatf("first RELEASE cycle not at mission values: %0s", core_side()));
        end else begin
          expected = wave_expected(t);
          k = load_pattern(t - plan_waits);

          // A load shift that has not come yet is a step waiting for the stream
          if (seen === WAVE_WAIT && expected === WAVE_SHIFT && k >= 0 &&
              (plan_stop < 0 || t < plan_stop)) begin
            plan_waits++;
            if (k < waits_of.size()) waits_of[k]++;
          end else if (t >= plan_limit())
            wave_error($sformatf(
                       "cut_req_o still high in session cycle %0d, CYCLES %0d", t, plan_limit()));
          else if (seen !== expected)
            wave_error($sformatf(
                       "session cycle %0d test_mode/cut_rst_no/cut_clk_en/scan_en %04b, %04b expected",
                       t,
                       seen,
                       expected
                       ));
          if (cut_rst_n === 1'b0 && chain_si !== '0) wave_error("chain_si_o not zero in RESET");
        end
      end else if (!at_mission()) begin
        wave_error($sformatf("core side off its mission values: %0s", core_side()));
      end

      // End of session
      if (release_at >= 0 && ack_low_at < 0 && cut_ack === 1'b0) ack_low_at = cycle;
      if (done === 1'b1 && !done_q) done_rise = cycle;
      if (done === 1'b0 && done_q) done_fall = cycle;
      if (irq === 1'b1 && !irq_q) irq_rise = cycle;
    end
    rst_q  <= rst_n;
    req_q  <= cut_req;
    done_q <= done;
    irq_q  <= irq;
  end

  // Registered outputs hold still while the inputs change at the falling edge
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
    logic [NUM_CHAINS-1:0] chain_si;
  } outputs_t;

  outputs_t out_early;
  logic rst_early = 1'b0;
  int unsigned glitches = 0;

  function automatic outputs_t outputs_now();
    return
    '{
        apb.prdata,
        apb.pready,
        apb.pslverr,
        irq,
        done,
        pass,
        cut_req,
        test_mode,
        cut_rst_n,
        cut_clk_en,
        scan_en,
        pd_ready,
        chain_si
    }
    ;
  endfunction

  always @(posedge clk) begin
    #1;
    out_early = outputs_now();
    rst_early = rst_n;
  end

  always @(posedge clk) begin
    if (cycle > 1 && rst_n === rst_early && outputs_now() !== out_early) begin
      glitches++;
      if (glitches <= 5)
        error($sformatf(
              "an output changed between clock edges: %h then %h", out_early, outputs_now()));
    end
  end

  // Test state
  obm_apb_host host;
  obm_lbist_sys_agent sys;
  obl_ref_model model;
  obl_core_netlist netlist;
  obl_rng stim;
  int unsigned sessions = 0;
  int unsigned fails = 0;
  int unsigned aborts = 0;
  logic [6:0] irq_expected = '0;

  // Session figures from the formulas of the interface specification
  function automatic longint spec_init(obl_session_t s);
    return s.mode ? longint'(s.init_steps) * s.shift_div : 0;
  endfunction

  function automatic longint spec_period(obl_session_t s);
    return spec_init(s) + longint'(s.shift_len) * s.shift_div + s.dead_pre + s.capture +
        s.dead_post;
  endfunction

  function automatic longint spec_cycles(obl_session_t s);
    return longint'(s.settle) + longint'(s.patterns) * spec_period(s) +
        longint'(s.shift_len) * s.shift_div + s.dead_pre + s.reset_cycles + s.settle;
  endfunction

  function automatic longint spec_loop_end(obl_session_t s);
    return longint'(s.settle) + longint'(s.patterns) * spec_period(s) +
        longint'(s.shift_len) * s.shift_div;
  endfunction

  function automatic longint spec_stopped_cycles(obl_session_t s, longint a);
    return a + 1 + s.dead_pre + s.reset_cycles + s.settle;
  endfunction

  // First cycle of the load of pattern k, or of the final unload for k = PATTERNS
  function automatic longint spec_load_start(obl_session_t s, int unsigned k);
    return longint'(s.settle) + longint'(k) * spec_period(s) + (k < s.patterns ? spec_init(s) : 0);
  endfunction

  function automatic longint spec_checkpoint_end(obl_session_t s, int unsigned j);
    int unsigned last = (j + 1) * s.interval;
    if (last > s.patterns) last = s.patterns;
    return spec_load_start(s, last) + longint'(s.shift_len) * s.shift_div - 1;
  endfunction

  function automatic longint spec_first_capture(obl_session_t s, int unsigned k);
    return spec_load_start(s, k) + longint'(s.shift_len) * s.shift_div + s.dead_pre;
  endfunction

  function automatic int unsigned spec_applied(obl_session_t s, longint a);
    int unsigned count = 0;
    for (int unsigned k = 0; k < s.patterns; k++)
    if (spec_first_capture(s, k) + s.capture - 1 <= a) count++;
    return count;
  endfunction

  function automatic int unsigned spec_loads(obl_session_t s, longint a);
    int unsigned count = 0;
    for (int unsigned k = 0; k < s.patterns; k++) if (spec_first_capture(s, k) <= a) count++;
    return count;
  endfunction

  function automatic int unsigned spec_compared(obl_session_t s, longint a);
    int unsigned count = 0;
    for (int unsigned j = 0; j < (s.patterns + s.interval - 1) / s.interval; j++)
    if (spec_checkpoint_end(s, j) + 2 <= a) count++;
    return count;
  endfunction

  // Registers after an abort or a stream error sampled in session cycle a, no checkpoint failing
  function automatic obl_outcome_t spec_stopped(obl_session_t s, int unsigned result, longint a);
    obl_outcome_t o;
    o.result = result;
    o.cycles = spec_stopped_cycles(s, a);
    o.applied = spec_applied(s, a);
    o.compared = spec_compared(s, a);
    o.failed = 0;
    o.first = 0;
    o.fail_sig = '0;
    return o;
  endfunction

  function automatic logic [31:0] status_word(int unsigned result);
    return {21'd0, 3'(result), 5'd0, result == RES_PASSED, 1'b1, 1'b0};
  endfunction

  function automatic string outcome_text(obl_outcome_t o);
    return $sformatf(
        "RESULT %0d, APPLIED %0d, CYCLES %0d, COMPARED %0d, FAILED %0d, FIRST %0d, FAIL_SIG %h",
        o.result,
        o.applied,
        o.cycles,
        o.compared,
        o.failed,
        o.first,
        o.fail_sig[MISR_W-1:0]
    );
  endfunction

  // Register writes of a session
  task automatic write_session(obl_session_t s);
    host.write(16'(REG_CFG), cfg_word(s));
    host.write(16'(REG_SHIFT_LEN), 32'(s.shift_len));
    host.write(16'(REG_PATTERNS), 32'(s.patterns));
    host.write(16'(REG_INTERVAL), 32'(s.interval));
    host.write(16'(REG_TIMING), timing_word(s));
    host.write(16'(REG_STREAM_TIMEOUT), 32'(s.stream_timeout));
    for (int unsigned w = 0; w < SEED_WORDS; w++)
      host.write(16'(REG_SEED + 4 * w), s.seed[32*w+:32]);
  endtask

  task automatic write_mask(bit mask[]);
    for (int unsigned w = 0; w < MASK_WORDS; w++) begin
      logic [31:0] word = '0;
      for (int unsigned b = 0; b < 32; b++) word[b] = mask[32*w+b];
      host.write(16'(REG_MASK + 4 * w), word);
    end
  endtask

  task automatic write_sigs(obl_vec_t sigs[]);
    for (int unsigned j = 0; j < NUM_SIGS && j < sigs.size(); j++)
      for (int unsigned w = 0; w < MISR_WORDS; w++)
        host.write(16'(REG_EXP_SIG + 16 * j + 4 * w), sigs[j][32*w+:32]);
  endtask

  // Starts, with the timeline cleared
  function automatic void note_start(obl_session_t s, longint stop);
    plan = s;
    plan_stop = stop;
    plan_cycles = stop >= 0 ? spec_stopped_cycles(s, stop - 1) : spec_cycles(s);
    plan_waits = 0;
    waits_of = new[s.patterns];
    bad_record = -1;
    bad_take = -1;
    req_rise = -1;
    take_at = -1;
    c0 = -1;
    release_at = -1;
    ack_low_at = -1;
    done_rise = -1;
    done_fall = -1;
    irq_rise = -1;
    core_errors += u_core.errors;
    u_core.clear_counts();
    u_core.clear_loads();
  endfunction

  task automatic start_by_pin();
    @(negedge clk);
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    host.align();
  endtask

  task automatic start_by_ctrl();
    host.write(16'(REG_CTRL), 32'h1);
    start_cycle = cycle;
  endtask

  task automatic wait_done(longint limit);
    longint deadline = cycle + limit;
    while (done_rise < 0 && cycle < deadline) @(negedge clk);
    host.align();
    check(done_rise >= 0, $sformatf("done_o did not rise within %0d cycles", limit));
  endtask

  // Registers, pins, timeline and core after a session
  task automatic check_session(obl_outcome_t exp, int unsigned loads, bit done_before, string what);
    obl_outcome_t seen;
    logic [31:0] status;
    logic [31:0] data;
    string diff;
    int unsigned bad;

    phase = what;
    check(done === 1'b1 && pass === (exp.result == RES_PASSED), $sformatf(
          "done_o %b pass_o %b after the session", done, pass));

    // Result registers
    host.read(16'(REG_STATUS), status);
    check(status === status_word(exp.result), $sformatf(
          "STATUS reads %08h, %08h expected", status, status_word(exp.result)));
    seen.result = status[10:8];
    host.read(16'(REG_APPLIED), data);
    seen.applied = data;
    host.read(16'(REG_CYCLES), data);
    seen.cycles = longint'(data);
    host.read(16'(REG_CHECKPOINTS), data);
    seen.compared = data[4:0];
    seen.failed = data[12:8];
    seen.first = data[20:16];
    check((data & ~32'h001F_1F1F) == 0, $sformatf("CHECKPOINTS reads %08h, unlisted bits set", data
          ));
    seen.fail_sig = '0;
    for (int unsigned w = 0; w < MISR_WORDS; w++) begin
      host.read(16'(REG_FAIL_SIG + 4 * w), data);
      seen.fail_sig[32*w+:32] = data;
    end
    exp.fail_sig &= width_mask(MISR_W);
    progress($sformatf("%0s: expected %0s", what, outcome_text(exp)));
    progress($sformatf("%0s: seen     %0s", what, outcome_text(seen)));
    check(
        seen.result == exp.result && seen.applied == exp.applied && seen.cycles == exp.cycles &&
              seen.compared == exp.compared && seen.failed == exp.failed &&
              seen.first == exp.first && seen.fail_sig == exp.fail_sig,
        "result registers differ from the reference model");

    // Timeline on the ports
    check(req_rise == start_cycle + 2, $sformatf(
          "cut_req_o rose %0d cycles after the start, 2 expected", req_rise - start_cycle));
    check(take_at >= 0 && c0 == take_at + 1, $sformatf(
          "test_mode_o rose in cycle %0d, the acknowledge was taken in %0d", c0, take_at));
    check(
        release_at - c0 == exp.cycles, $sformatf(
        "cut_req_o fell %0d cycles after test_mode_o rose, CYCLES %0d", release_at - c0, exp.cycles
        ));
    check(ack_low_at >= 0 && done_rise == ack_low_at + 1, $sformatf(
          "done_o rose in cycle %0d, first RELEASE cycle with cut_ack_i low %0d",
          done_rise,
          ack_low_at
          ));
    if (done_before)
      check(done_fall == start_cycle + 1, $sformatf(
            "done_o fell %0d cycles after the start, 1 expected", done_fall - start_cycle));
    check(irq_rise == done_rise + 1, $sformatf(
          "irq_o rose %0d cycles after done_o, 1 expected", irq_rise - done_rise));
    check(wave_errors == 0, $sformatf("%0d core-side cycles off the timeline", wave_errors));
    wave_errors = 0;

    // Counters and interrupt
    sessions++;
    if (exp.result == RES_FAILED) fails++;
    if (exp.result == RES_ABORTED) aborts++;
    irq_expected[exp.result-1] = 1'b1;
    host.check(16'(REG_SESSIONS), 32'(sessions), '1, "SESSIONS");
    host.check(16'(REG_FAILS), 32'(fails), '1, "FAILS");
    host.check(16'(REG_ABORTS), 32'(aborts), '1, "ABORTS");
    host.check(16'(REG_IRQ_STATUS), 32'(irq_expected), '1, "IRQ_STATUS");
    irq_expected = '0;
    check(irq === 1'b1, "irq_o low with the result's interrupt enabled");
    host.write(16'(REG_IRQ_STATUS), 32'h7F);
    repeat (2) @(negedge clk);
    host.align();
    check(irq === 1'b0, "irq_o high after IRQ_STATUS was cleared");
    host.check(16'(REG_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS after the clear");

    // Loads the core saw, and its state after the session
    check(u_core.num_loads() == loads, $sformatf(
          "%0d loads reached a capture, %0d expected", u_core.num_loads(), loads));
    bad = u_core.compare_loads(model, 0, loads < u_core.num_loads() ? loads : u_core.num_loads(),
                               diff);
    check(bad == 0, $sformatf("%0d loads differ from the model, first %0s", bad, diff));
    check(u_core.mixed_pulses == 0, $sformatf(
          "%0d pulses met flops with shift and capture at once", u_core.mixed_pulses));
    check(u_core.last_release_reset && u_core.at_reset(),
          "the core was not at its reset state when it was released");
    check(u_core.errors == 0, $sformatf("%0d core model errors", u_core.errors));
    progress($sformatf(
             "%0s: %0d loads, %0d shift, %0d capture and %0d reset pulses",
             what,
             u_core.num_loads(),
             u_core.shift_pulses,
             u_core.capture_pulses,
             u_core.reset_pulses
             ));

    // Core side back at mission values
    check(at_mission() && cut_req === 1'b0, $sformatf(
          "core side after the session: %0s", core_side()));
  endtask

  // Mid-session STATUS and a configuration write that must be refused
  task automatic check_busy(obl_session_t s);
    logic [31:0] data;
    while (c0 < 0 || cycle < c0 + s.settle + 3 * spec_period(s)) @(negedge clk);
    host.align();
    host.check(16'(REG_STATUS), 32'h0000_0041, '1, "STATUS in LOOP");
    host.write(16'(REG_CFG), 32'h0, 1'b1);
    host.check(16'(REG_CFG), cfg_word(s), '1, "CFG after a write in the session");
  endtask

  // The session of every run
  function automatic obl_session_t gl_session();
    obl_session_t s = default_session();
    s.capture = 2;
    s.dead_pre = 2;
    s.dead_post = 3;
    s.shift_div = 1;
    s.shift_len = CHAIN_LEN;
    s.patterns = 100;
    s.interval = 13;
    s.settle = 12;
    s.reset_cycles = 6;
    s.ack_timeout = 64;
    s.seed = {64'd0, stim.next(), stim.next() | 32'h1};
    return s;
  endfunction

  // Source stalls from record stall_from on. They are drawn from a seeded generator rather than
  // the source's $urandom knob, so that the RTL and the netlist see the same stalls while they
  // behave alike. A stall holds the source's word limit at the words taken, set after the rising
  // edge because the source decides at the falling edge. Random words follow the last record.
  obl_rng stall_rng;
  int stall_from = -1;
  int unsigned stall_per_mille = 0;
  int unsigned stalled = 0;

  always @(posedge clk) begin
    #1;
    if (stream_on && src != null) begin
      if (src.pending.size() == 0) begin
        src.limit = -1;
        if (src.taken.size() != 0) src.junk = 1'b1;
      end else if (stall_from >= 0 && src.pending[0].record >= stall_from &&
                   stall_rng.below(1000) < stall_per_mille) begin
        src.limit = int'(src.taken.size());
        stalled++;
      end else begin
        src.limit = -1;
      end
    end
  end

  // Deterministic session with INIT_STEPS filling the ring once
  function automatic obl_session_t det_session(int unsigned patterns, int unsigned interval);
    obl_session_t s = gl_session();
    s.mode = 1'b1;
    s.init_steps = RING_W / NUM_INPUTS;
    s.patterns = patterns;
    s.interval = interval;
    s.stream_timeout = 256;
    return s;
  endfunction

  // Random channel bits in every record, and a mask in record k when bit k of with_mask is set
  function automatic void det_records(logic [31:0] with_mask);
    for (int unsigned k = 0; k < model.cfg.patterns; k++) begin
      obl_chan_t bits[];
      bit record_mask[];
      bits = new[model.steps()];
      foreach (bits[n]) bits[n] = obl_chan_t'(stim.next()) & obl_chan_t'((1 << NUM_INPUTS) - 1);
      record_mask = new[NUM_CHAINS];
      foreach (record_mask[c]) record_mask[c] = stim.below(4) == 0;
      model.set_record(k, bits, with_mask[k], record_mask);
    end
  endfunction

  function automatic int unsigned session_words();
    int unsigned total = 0;
    for (int unsigned k = 0; k < model.cfg.patterns; k++)
      total += model.record_words(model.rec_has_mask[k]);
    return total;
  endfunction

  // Records, signatures and registers of a deterministic session, the static mask kept
  task automatic program_det(obl_session_t s, logic [31:0] with_mask);
    model.set_session(s);
    det_records(with_mask);
    model.run(netlist);
    check(model.session_cycles() == spec_cycles(s), $sformatf(
          "model CYCLES %0d, formula %0d", model.session_cycles(), spec_cycles(s)));
    foreach (model.sig_unknown[j])
      check(!model.sig_unknown[j], "an unknown bit reaches a signature");
    write_session(s);
    write_sigs(model.sig);
    progress($sformatf(
             "%0d patterns, INIT_STEPS %0d, records of %0d or %0d words, %0d words, CYCLES %0d",
             s.patterns,
             s.init_steps,
             model.record_words(1'b0),
             model.record_words(1'b1),
             session_words(),
             spec_cycles(
                 s
             )
             ));
  endtask

  // Queue record 0 from the first REQUEST cycle and record k from the first cycle of the load of
  // pattern k - 1. The record numbered bad carries the header of the pattern before it.
  function automatic void queue_records(obl_session_t s, int bad);
    src.clear();
    for (int unsigned k = 0; k < s.patterns; k++) begin
      logic [31:0] words[$];
      model.record(k, words);
      if (int'(k) == bad) words[0][15:0] = 16'(k - 1);
      if (k == 0) src.push_record(k, words, obm_lbist_stream_src::REL_REQUEST);
      else src.push_record(k, words, obm_lbist_stream_src::REL_SESSION, spec_load_start(s, k - 1));
    end
  endfunction

  // Log pd_ready_o from this cycle on, called at a falling edge
  function automatic void watch_stream();
    ready_log.delete();
    ready_base = cycle;
    ready_watch = 1'b1;
  endfunction

  // Words taken and pd_ready_o against the rules of the pattern stream. words is the session's
  // count, or -1 when the session stops before its end. stop_at is the first STOP cycle.
  function automatic void check_stream(string what, int words, longint stop_at);
    int unsigned junk = 0;
    int unsigned outside = 0;
    int unsigned high = 0;
    int unsigned closed_high = 0;
    longint first_closed = -1;
    longint last_word = -1;

    foreach (src.taken[i]) begin
      if (src.taken[i].record < 0) junk++;
      if (src.taken[i].cycle < start_cycle + 2 || src.taken[i].cycle >= stop_at ||
          (bad_take >= 0 && src.taken[i].cycle > bad_take + 1))
        outside++;
    end
    if (words >= 0) begin
      check(src.taken.size() == words && junk == 0, $sformatf(
            "%0d words taken (%0d past the last record), %0d expected", src.taken.size(), junk, words
            ));
      if (src.taken.size() == words && words > 0) last_word = src.taken[words-1].cycle;
    end else begin
      check(junk == 0, $sformatf("%0d words taken past the last record", junk));
    end
    check(outside == 0, $sformatf(
          "%0d words taken before REQUEST, from STOP on or after the stream error", outside));

    // Closed from STOP, after the last word and after a stream error
    foreach (ready_log[i]) begin
      longint x = ready_base + i;
      bit closed = x < start_cycle + 2 || x >= stop_at || (last_word >= 0 && x > last_word) ||
          (bad_take >= 0 && x >= bad_take + 2);
      if (ready_log[i] === 1'b1) high++;
      if (closed && ready_log[i] !== 1'b0) begin
        closed_high++;
        if (first_closed < 0) first_closed = x;
      end
    end
    check(closed_high == 0, $sformatf(
          "pd_ready_o not low in %0d cycles where the stream is closed, first %0d cycles after the start",
          closed_high,
          first_closed - start_cycle
          ));
    progress($sformatf(
             "%0s: %0d words taken, pd_ready_o high in %0d cycles, the last word %0d cycles after the start",
             what,
             src.taken.size(),
             high,
             src.taken.size() != 0 ? src.taken[$].cycle - start_cycle : -1
             ));
    ready_watch = 1'b0;
  endfunction

  // Session 4: a deterministic session that passes, the source steady and then stalling, masks in
  // records 1, 2, 4, 7, 8, 10 and 11
  task automatic run_det_pass();
    obl_session_t s = det_session(DET_PATTERNS, 3);
    obl_outcome_t exp;
    string waits_text = "";

    phase = "det model";
    program_det(s, 32'hD96);
    exp = model.outcome(model.sig, model.sig);
    check(exp.result == RES_PASSED && exp.cycles == spec_cycles(s) && exp.applied == s.patterns &&
              exp.compared == model.checkpoints(), "model outcome of the deterministic session");

    phase = "det pass";
    sys.normal(1, 2, 1, 2);
    note_start(s, -1);
    queue_records(s, -1);
    stall_from = STEADY_RECORDS;
    stall_per_mille = STALL_PER_MILLE;
    stalled = 0;
    watch_stream();
    start_by_ctrl();
    wait_done(3 * spec_cycles(s));
    stall_from = -1;

    // Waits are seen on the core side, none while the source keeps the steady rate
    foreach (waits_of[k]) waits_text = {waits_text, $sformatf(" %0d", waits_of[k])};
    progress($sformatf(
             "det pass: source held in %0d cycles, %0d cycles of waits, per pattern%0s",
             stalled,
             plan_waits,
             waits_text
             ));
    for (int unsigned k = 0; k < STEADY_RECORDS; k++)
      check(waits_of[k] == 0, $sformatf("pattern %0d waited at the steady rate", k));
    check(plan_waits != 0, "no step waited for the stalling source");
    exp.cycles += plan_waits;
    check_session(exp, s.patterns, 1'b1, "det pass");
    check_stream("det pass", int'(session_words()), c0 + spec_loop_end(s) + plan_waits);
  endtask

  // Session 5: a short deterministic session whose record 3 carries pattern number 2
  task automatic run_det_header();
    obl_session_t s = det_session(5, 1);
    obl_outcome_t exp;
    longint at;

    phase = "det header model";
    program_det(s, 32'b01010);

    phase = "det header";
    sys.normal(2, 2, 1, 1);
    note_start(s, -1);
    bad_record = 3;
    queue_records(s, bad_record);
    watch_stream();
    start_by_pin();
    wait_done(3 * spec_cycles(s));
    if (bad_take < 0 || c0 < 0) begin
      error("the wrong header of record 3 was never taken in the session");
      ready_watch = 1'b0;
      return;
    end
    at = bad_take + 1 - c0;
    progress($sformatf(
             "det header: wrong header taken in session cycle %0d, the stream error sampled in %0d",
             bad_take - c0,
             at
             ));
    check(plan_waits == 0, $sformatf("%0d cycles of waits at the steady rate", plan_waits));
    exp = spec_stopped(s, RES_STREAM_ERROR, at);
    check_session(exp, spec_loads(s, at), 1'b1, "det header");
    check_stream("det header", -1, c0 + at + 1);
    bad_record = -1;
  endtask

  // Sessions 6 and 7: abort_i in the load of pattern 2, and the same session started by start_i
  // in the cycle in which done_o rises. The result registers of the aborted session are cleared in
  // that CHECK cycle, so it is checked on the ports, the core and the counters only.
  task automatic run_det_abort();
    obl_session_t s = det_session(6, 2);
    obl_outcome_t exp;
    longint at;
    longint deadline;
    longint done_at;
    string diff;
    int unsigned loads;
    int unsigned bad;

    phase = "det abort model";
    program_det(s, 32'b001010);
    at = spec_load_start(s, 2) + 10;
    loads = spec_loads(s, at);

    phase = "det abort";
    sys.normal(1, 3, 1, 3);
    note_start(s, at + 1);
    queue_records(s, -1);
    watch_stream();
    start_by_pin();

    // abort_i high in session cycle at
    deadline = cycle + 3 * spec_cycles(s);
    while ((c0 < 0 || cycle < c0 + at) && cycle < deadline) @(negedge clk);
    check(c0 >= 0 && cycle == c0 + at, "session cycle of the abort never came");
    abort = 1'b1;
    @(negedge clk);
    abort = 1'b0;

    // done_o seen at the falling edge of the cycle in which it rises
    while (done !== 1'b1 && cycle < deadline) @(negedge clk);
    done_at = cycle;
    check(done === 1'b1 && pass === 1'b0, $sformatf(
          "done_o %b pass_o %b after the abort", done, pass));
    progress($sformatf(
             "det abort: abort_i in session cycle %0d, CYCLES %0d seen, %0d expected",
             at,
             release_at - c0,
             spec_stopped_cycles(
                 s, at
             )
             ));
    check(release_at - c0 == spec_stopped_cycles(s, at), $sformatf(
          "cut_req_o fell %0d cycles after test_mode_o rose, %0d expected",
          release_at - c0,
          spec_stopped_cycles(
              s, at
          )
          ));
    check(ack_low_at >= 0 && done_at == ack_low_at + 1, $sformatf(
          "done_o rose in cycle %0d, first RELEASE cycle with cut_ack_i low %0d", done_at, ack_low_at
          ));
    check(plan_waits == 0, $sformatf("%0d cycles of waits at the steady rate", plan_waits));
    check(wave_errors == 0, $sformatf("%0d core-side cycles off the timeline", wave_errors));
    wave_errors = 0;
    check(u_core.num_loads() == loads, $sformatf(
          "%0d loads reached a capture, %0d expected", u_core.num_loads(), loads));
    bad = u_core.compare_loads(model, 0, loads < u_core.num_loads() ? loads : u_core.num_loads(),
                               diff);
    check(bad == 0, $sformatf("%0d loads differ from the model, first %0s", bad, diff));
    check(u_core.last_release_reset && u_core.at_reset(),
          "the core was not at its reset state when it was released");
    check(u_core.errors == 0, $sformatf("%0d core model errors", u_core.errors));
    check_stream("det abort", -1, c0 + at + 1);
    sessions++;
    aborts++;
    irq_expected[RES_ABORTED-1] = 1'b1;

    // Next session at once, on the same records
    phase = "det after abort";
    note_start(s, -1);
    queue_records(s, -1);
    watch_stream();
    start = 1'b1;
    start_cycle = cycle;
    @(negedge clk);
    start = 1'b0;
    @(negedge clk);
    check(irq_rise == done_at + 1, $sformatf(
          "irq_o rose %0d cycles after done_o of the aborted session, 1 expected",
          irq_rise - done_at
          ));
    done_rise = -1;
    irq_rise  = -1;
    host.align();

    // Interrupt and counters of the aborted session while the next one runs
    host.check(16'(REG_SESSIONS), 32'(sessions), '1, "SESSIONS after the abort");
    host.check(16'(REG_ABORTS), 32'(aborts), '1, "ABORTS after the abort");
    host.check(16'(REG_IRQ_STATUS), 32'(irq_expected), '1, "IRQ_STATUS after the abort");
    host.write(16'(REG_IRQ_STATUS), 32'h7F);
    irq_expected = '0;
    repeat (2) @(negedge clk);
    host.align();
    check(irq === 1'b0, "irq_o high after IRQ_STATUS was cleared in the session");

    wait_done(3 * spec_cycles(s));
    exp = model.outcome(model.sig, model.sig);
    check(plan_waits == 0, $sformatf("%0d cycles of waits at the steady rate", plan_waits));
    check_session(exp, s.patterns, 1'b1, "det after abort");
    check_stream("det after abort", int'(session_words()), c0 + spec_loop_end(s));
  endtask

  task automatic run_flow();
    obl_session_t s;
    obl_core_cfg_t core_cfg;
    obl_outcome_t exp;
    obl_fault_t fault;
    obl_vec_t faulty[];
    bit mask[];
    int first = -1;
    int unsigned checkpoints;
    longint stop_at;

    // Reset and identity
    phase = "reset";
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    host.align();
    progress("reset released");
    host.check(16'(REG_ID), ID_VALUE, '1, "ID");
    host.check(16'(REG_CAPS0), CAPS0_VALUE, '1, "CAPS0");
    host.check(16'(REG_CAPS1), CAPS1_VALUE, '1, "CAPS1");
    host.check(16'(REG_STATUS), 32'h0, '1, "STATUS after reset");
    host.write(16'(REG_IRQ_ENABLE), 32'h7F);

    // Core, session and mask on the model
    phase = "model";
    core_cfg = default_core(NUM_CHAINS, CHAIN_LEN);
    core_cfg.seed = CORE_SEED;
    core_cfg.se_delay = SE_DELAY;
    netlist = new(core_cfg);
    u_core.set_netlist(netlist);
    u_core.clear_counts();
    s = gl_session();
    mask = new[NUM_CHAINS];
    foreach (mask[c]) mask[c] = stim.below(16) == 0;
    model.set_session(s);
    model.set_static_mask(mask);
    model.run(netlist);
    checkpoints = model.checkpoints();
    check(model.session_cycles() == spec_cycles(s), $sformatf(
          "model CYCLES %0d, formula %0d", model.session_cycles(), spec_cycles(s)));
    foreach (model.sig_unknown[j])
      check(!model.sig_unknown[j], "an unknown bit reaches a signature");
    progress($sformatf(
             "core of %0d flops and %0d gates, chains of %0d to %0d flops, %0d chains masked",
             netlist.num_flops,
             netlist.num_gates,
             core_cfg.min_len,
             core_cfg.max_len,
             mask.sum() with (int'(item))
             ));
    progress($sformatf(
             "%0d patterns, SHIFT_LEN %0d, %0d checkpoints of %0d, CYCLES %0d",
             s.patterns,
             s.shift_len,
             checkpoints,
             s.interval,
             spec_cycles(
                 s
             )
             ));

    // A fault whose first failing checkpoint has checkpoints after it
    for (
        int unsigned tries = 0;
        tries < FAULT_TRIES && !(first >= 1 && first + 2 <= int'(checkpoints));
        tries++
    ) begin
      fault = netlist.fault_at(stim.below(netlist.num_faults()));
      first = model.fault_checkpoint(fault);
    end
    if (!(first >= 1 && first + 2 <= int'(checkpoints))) begin
      error($sformatf("no fault in %0d tries fails first at a middle checkpoint", FAULT_TRIES));
      return;
    end
    model.fault_signatures(fault, faulty);
    progress($sformatf(
             "fault %0s, first failing checkpoint %0d, signature %h for %h",
             netlist.fault_name(
                 fault
             ),
             first,
             faulty[first][MISR_W-1:0],
             model.sig[first][MISR_W-1:0]
             ));

    write_session(s);
    write_mask(mask);
    write_sigs(model.sig);

    // Session 1: passes, started by start_i
    phase = "pass";
    sys.normal(1, 1, 2, 2);
    note_start(s, -1);
    start_by_pin();
    check_busy(s);
    wait_done(3 * spec_cycles(s));
    exp = model.outcome(model.sig, model.sig);
    check(exp.cycles == spec_cycles(s) && exp.applied == s.patterns,
          "model outcome of the passing session differs from the formula");
    check_session(exp, s.patterns, 1'b0, "pass");

    // Session 2: the same with the fault, started by CTRL.START
    phase = "fault";
    u_core.set_fault(fault);
    sys.normal(3, 3, 1, 1);
    note_start(s, -1);
    start_by_ctrl();
    wait_done(3 * spec_cycles(s));
    exp = model.fault_outcome(fault);
    check(
        exp.result == RES_FAILED && exp.first == first && exp.compared == checkpoints &&
              exp.cycles == spec_cycles(
        s), "model outcome of the faulty session");
    check_session(exp, s.patterns, 1'b1, "fault");

    // Session 3: the fault with STOP_ON_FAIL, which stops as an abort in cycle e + 3
    phase = "stop on fail";
    s.stop_on_fail = 1'b1;
    model.cfg.stop_on_fail = 1'b1;
    host.write(16'(REG_CFG), cfg_word(s));
    stop_at = spec_checkpoint_end(s, first) + 3;
    sys.normal(2, 2, 3, 3);
    note_start(s, stop_at + 1);
    start_by_pin();
    wait_done(3 * spec_cycles(s));
    exp = model.fault_outcome(fault);
    check(
        exp.result == RES_FAILED && exp.first == first && exp.compared == first + 1 &&
              exp.cycles == spec_stopped_cycles(
        s, stop_at) && exp.applied == spec_applied(s, stop_at),
        "model outcome of the stopped session");
    check_session(exp, spec_loads(s, stop_at), 1'b1, "stop on fail");
    u_core.clear_fault();

    // Deterministic sessions on the block testbench's stream source
    stream_on = 1'b1;
    run_det_pass();
    run_det_header();
    run_det_abort();
  endtask

  // Watchdog
  initial begin
    longint limit = 100_000;
    void'($value$plusargs("watchdog=%d", limit));
    wait (cycle >= limit);
    $display("TEST FAILED: watchdog at cycle %0d in %s", cycle, phase);
    $finish;
  end

  initial begin
    int unsigned total;
    host = new(apb, HALF, "apb");
    host.idle();
    sys   = new(sys_bus, "sys");
    src   = new(pd_bus, HALF, "stream");
    stall_rng = new(STALL_SEED);
    stim  = new(STIM_SEED);
    noise = new(STIM_SEED + 1);
    model = new(NUM_CHAINS, RING_W, MISR_W, NUM_INPUTS, NUM_SIGS);
`ifdef OBM_GL_RTL
    $display("gl lbist test: RTL of obm_lbist_top");
`else
    $display("gl lbist test: netlist of obm_lbist_top");
`endif
    $display(
        "%0d chains, MAX_SHIFT %0d, ring %0d, MISR %0d, %0d inputs, %0d signatures, DET_EN %0d",
        NUM_CHAINS, MAX_SHIFT, RING_W, MISR_W, NUM_INPUTS, NUM_SIGS, DET_EN);
    fork
      sys.run();
      src.run();
    join_none
    #1;
    run_flow();

    phase = "end";
    repeat (4) @(negedge clk);
    core_errors += u_core.errors;
    total = errors + host.errors + sys.errors + src.errors + core_errors;
    $display(
        "%0d sessions, %0d checks, %0d errors (testbench %0d, APB %0d, system %0d, stream %0d, core %0d)",
        sessions, checks, total, errors, host.errors, sys.errors, src.errors, core_errors);
    if (total == 0 && checks != 0 && sessions == 7) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", total);
    $finish;
  end

endmodule
