// Logic BIST mission safety proof harness

module obm_lbist_safety_formal
  import obm_lbist_pkg::*;
#(
    parameter int unsigned MAX_SHIFT  = 16,
    parameter int unsigned NUM_SIGS   = 2,
    parameter bit          DET_EN     = 1'b1,
    parameter int unsigned DEAD_MAX   = 3,
    parameter int unsigned SETTLE_MAX = 6,
    parameter int unsigned RESET_MAX  = 3,
    parameter int unsigned DIV_MAX    = 2,
    parameter int unsigned COUNT_MAX  = 3,
    parameter int unsigned INIT_MAX   = 2,
    localparam int unsigned RING_W    = 32,
    localparam int unsigned MISR_W    = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input obl_cfg_t             cfg_i,
    input logic                 start_i,
    input logic                 abort_i,
    input logic                 cut_ack_i,
    input logic                 ctl_start_i,
    input logic                 ctl_abort_i,
    input logic                 header_error_i,
    input logic                 starved_i,
    input logic                 chan_valid_i,
    input logic     [RING_W-1:0] seed_i,
    input logic     [MISR_W-1:0] misr_i
);

  localparam int unsigned DEAD_W = 4;
  localparam logic [DEAD_W-1:0] DEAD_LIMIT = DEAD_W'(DEAD_MAX);

  obm_lbist_cfg_if #(
      .NUM_CHAINS(32),
      .RING_W    (RING_W),
      .MISR_W    (MISR_W),
      .NUM_SIGS  (NUM_SIGS)
  ) cfg ();
  obm_lbist_ctl_if #(.MISR_W(MISR_W)) ctl ();
  obm_lbist_seq_if seq ();
  obm_lbist_step_if step ();
  obm_lbist_chan_if #(.NUM_INPUTS(4)) chan ();
  obm_lbist_sig_if #(.MISR_W(MISR_W)) sig ();
  obm_lbist_stream_if stream ();

  logic cut_req;
  logic done;
  logic pass;
  logic scan_en;
  logic cut_clk_en;
  logic test_mode;
  logic cut_rst_n;

  // Both flags start low, so that nothing is checked before the first clock edge or before the
  // first reset, which is the only event that gives the units a known state.
  /* verilator lint_off PROCASSINIT */
  logic started_q = 1'b0;
  logic reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  // Registered history
  logic                    rst_n_q;
  logic                    busy_q;
  obl_cfg_t                cfg_q;
  logic                    cut_req_q;
  logic                    cut_ack_q;
  logic                    scan_en_q;
  logic       [DEAD_W-1:0] rise_left_q;
  logic       [DEAD_W-1:0] fall_left_q;

  logic                    core_mission;
  logic                    mission;
  logic                    legal;
  logic                    in_seq;
  logic                    rise_now;
  logic                    fall_now;
  logic       [DEAD_W-1:0] rise_left;
  logic       [DEAD_W-1:0] fall_left;

  // Units under proof
  obm_lbist_session #(
      .MAX_SHIFT(MAX_SHIFT),
      .RING_W   (RING_W),
      .MISR_W   (MISR_W),
      .NUM_SIGS (NUM_SIGS),
      .DET_EN   (DET_EN)
  ) u_session (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg      (cfg),
      .ctl      (ctl),
      .seq      (seq),
      .sig      (sig),
      .stream   (stream),
      .start_i  (start_i),
      .abort_i  (abort_i),
      .cut_ack_i(cut_ack_i),
      .cut_req_o(cut_req),
      .done_o   (done),
      .pass_o   (pass)
  );

  obm_lbist_seq #(
      .MAX_SHIFT(MAX_SHIFT),
      .DET_EN   (DET_EN)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg         (cfg),
      .ctl         (seq),
      .step        (step),
      .chan        (chan),
      .scan_en_o   (scan_en),
      .cut_clk_en_o(cut_clk_en),
      .test_mode_o (test_mode),
      .cut_rst_no  (cut_rst_n)
  );

  // Drive the register file and stream sides freely
  assign cfg.cfg = cfg_i;
  assign cfg.seed = seed_i;
  assign cfg.mask = '0;
  assign cfg.sigs = '0;
  assign ctl.start = ctl_start_i;
  assign ctl.abort = ctl_abort_i;
  assign stream.header_error = header_error_i;
  assign stream.starved = starved_i;
  assign chan.valid = chan_valid_i;
  assign chan.bits = '0;
  assign sig.misr = misr_i;

  // Keep the configuration small, and steady from CHECK to the end of RELEASE as the register
  // file does by refusing writes in a session
  a_small :
  assume property (@(posedge clk_i) (32'(cfg_i.dead_pre) <= DEAD_MAX) &&
                   (32'(cfg_i.dead_post) <= DEAD_MAX) && (32'(cfg_i.settle) <= SETTLE_MAX) &&
                   (32'(cfg_i.reset_cycles) <= RESET_MAX) && (32'(cfg_i.shift_div) <= DIV_MAX) &&
                   (32'(cfg_i.shift_len) <= COUNT_MAX) && (32'(cfg_i.patterns) <= COUNT_MAX) &&
                   (32'(cfg_i.interval) <= COUNT_MAX) && (32'(cfg_i.init_steps) <= INIT_MAX));

  a_steady :
  assume property (@(posedge clk_i) !started_q || !busy_q || (cfg_i == cfg_q));

  // Keep the previous cycle
  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    reset_seen_q <= reset_seen_q || !rst_ni;
    rst_n_q      <= rst_ni;
    busy_q       <= ctl.busy;
    cfg_q        <= cfg_i;
    cut_req_q    <= cut_req;
    cut_ack_q    <= cut_ack_i;
  end

  // Count the dead cycles down from each scan enable edge
  assign rise_now  = scan_en && !scan_en_q;
  assign fall_now  = !scan_en && scan_en_q;
  assign rise_left = rise_now ? cfg_i.dead_post : rise_left_q;
  assign fall_left = fall_now ? cfg_i.dead_pre : fall_left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_en_q   <= 1'b0;
      rise_left_q <= '0;
      fall_left_q <= '0;
    end else begin
      scan_en_q   <= scan_en;
      rise_left_q <= (rise_left == '0) ? '0 : rise_left - 1'b1;
      fall_left_q <= (fall_left == '0) ? '0 : fall_left - 1'b1;
    end
  end

  assign core_mission = !test_mode && cut_rst_n && cut_clk_en && !scan_en;
  assign mission = core_mission && !cut_req;
  assign in_seq = (ctl.phase == OBL_PHASE_SETTLE) || (ctl.phase == OBL_PHASE_LOOP) ||
      (ctl.phase == OBL_PHASE_STOP) || (ctl.phase == OBL_PHASE_RESET);
  assign legal = (cfg_i.settle >= 8'(cfg_i.dead_post)) && (cfg_i.dead_pre != '0) &&
      (cfg_i.dead_post != '0) && (cfg_i.shift_div != '0) && (cfg_i.shift_len != '0) &&
      (cfg_i.capture != '0) && (cfg_i.capture <= 3'd4) && (cfg_i.reset_cycles != '0) &&
      (cfg_i.patterns != '0) && (cfg_i.interval != '0);

  // Mission values outside a session, from the first reset cycle for the sequencer's outputs
  // and from the first edge of the reset for the request
  p_mission_reset :
  assert property (@(posedge clk_i) rst_ni || core_mission);

  p_mission_after_reset :
  assert property (@(posedge clk_i) !started_q || rst_n_q || mission);

  p_mission_idle :
  assert property (@(posedge clk_i) !reset_seen_q || ctl.busy || mission);

  // No pulse in the dead cycles after a fall, nor with scan enable high after a rise
  p_dead_fall :
  assert property (@(posedge clk_i) !reset_seen_q || !rst_ni || !cut_clk_en || (fall_left == '0));

  p_dead_rise :
  assert property (@(posedge clk_i) !reset_seen_q || !rst_ni || !cut_clk_en || !scan_en ||
                   (rise_left == '0));

  // Request rises only after a cycle with the acknowledge low
  p_request_rise :
  assert property (@(posedge clk_i) !reset_seen_q || !cut_req || cut_req_q || !cut_ack_q);

  // Invariants that make the proof inductive: the sequencer runs exactly in the session's RUN
  // state, on a configuration that passed CHECK, and the dead counts stay within the loaded limits
  h_seq_in_run :
  assert property (@(posedge clk_i) !reset_seen_q || (seq.phase == OBL_PHASE_IDLE) ||
                   (ctl.phase == seq.phase));

  h_run_has_seq :
  assert property (@(posedge clk_i) !reset_seen_q || !ctl.busy || (ctl.phase != OBL_PHASE_IDLE));

  h_checked :
  assert property (@(posedge clk_i) !reset_seen_q || !ctl.busy || (ctl.phase == OBL_PHASE_CHECK) ||
                   legal);

  h_request_idle :
  assert property (@(posedge clk_i) !reset_seen_q || !cut_req || (ctl.phase == OBL_PHASE_REQUEST) ||
                   in_seq);

  h_dead_limit :
  assert property (@(posedge clk_i) !reset_seen_q || ((rise_left_q <= DEAD_LIMIT) &&
                                                       (fall_left_q <= DEAD_LIMIT)));

  // Reachability
  c_passed :
  cover property (@(posedge clk_i) reset_seen_q && done && pass);

  c_lost_in_reset :
  cover property (@(posedge clk_i) reset_seen_q && seq.lost && (seq.phase == OBL_PHASE_RESET));

  c_stream_wait :
  cover property (@(posedge clk_i) reset_seen_q && step.want && (seq.phase == OBL_PHASE_LOOP));

  c_capture :
  cover property (@(posedge clk_i) reset_seen_q && seq.applied && (cfg_i.capture == 3'd4));

  // A pulse with scan enable low within DEAD_POST cycles of a rise, after an early abort. The
  // specification's literal rule forbids it, the abort's cycle count demands it.
  c_rise_then_abort :
  cover property (@(posedge clk_i) reset_seen_q && rst_ni && cut_clk_en && !scan_en &&
                  (rise_left != '0));

endmodule
