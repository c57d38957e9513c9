// Logic BIST sequencer checks

module obm_lbist_seq_chk
  import obm_lbist_pkg::*;
(
    input logic       clk_i,
    input logic       rst_ni,
    input obl_cfg_t   cfg_i,
    input logic       go,
    input logic       stop,
    input logic       lost,
    input logic       applied,
    input logic       checkpoint,
    input logic       finished,
    input obl_phase_e phase,
    input logic       ring_seed,
    input logic       ring_clear,
    input logic       ring_step,
    input logic       load,
    input logic       hold,
    input logic       take,
    input logic       unload,
    input logic       mask_next,
    input logic       step_checkpoint,
    input logic       want,
    input logic       chan_valid,
    input logic       det,
    input logic       final_unload,
    input logic       init_pending,
    input logic       scan_en_o,
    input logic       cut_clk_en_o,
    input logic       test_mode_o,
    input logic       cut_rst_no
);

  localparam int unsigned DEAD_W = 4;
  localparam int unsigned LEN_W = 10;
  localparam int unsigned TALLY_W = 64;
  localparam logic [LEN_W-1:0] LEN_MAX = '1;

  typedef logic [TALLY_W-1:0] tally_t;

  // Session configuration, kept after the session for the mission pulses that follow it. The
  // session's own fields (STOP_ON_FAIL and the time-outs) are not read here.
  /* verilator lint_off UNUSEDSIGNAL */
  obl_cfg_t               session_q;
  /* verilator lint_on UNUSEDSIGNAL */

  // Dead cycles left after the latest scan enable edges
  logic                   scan_en_prev_q;
  logic     [DEAD_W-1:0]  rise_left_q;
  logic     [DEAD_W-1:0]  fall_left_q;
  logic                   rise_now;
  logic                   fall_now;
  logic     [DEAD_W-1:0]  rise_left;
  logic     [DEAD_W-1:0]  fall_left;

  // Phase lengths and session tallies
  obl_phase_e             phase_prev_q;
  logic     [LEN_W-1:0]   phase_len_q;
  logic     [LEN_W-1:0]   phase_len;
  logic                   halted_q;
  logic                   lost_seen_q;
  logic                   want_q;
  logic     [LEN_W-1:0]   since_load_q;
  tally_t                 cycles_q;
  tally_t                 applied_q;
  tally_t                 checkpoints_q;
  tally_t                 pattern_steps_q;
  tally_t                 pattern_shifts_q;
  tally_t                 final_shifts_q;

  // Expected counts
  logic                   in_loop;
  logic                   mission;
  logic                   stopping;
  tally_t                 pattern_cycles;
  tally_t                 session_cycles;
  tally_t                 steps_per_pattern;
  tally_t                 checkpoints_low;

  assign in_loop = (phase == OBL_PHASE_SETTLE) || (phase == OBL_PHASE_LOOP);
  assign mission = !scan_en_o && cut_clk_en_o && !test_mode_o && cut_rst_no;
  assign stopping = (in_loop && (stop || lost)) || (phase != OBL_PHASE_IDLE && lost);

  // Cycles in the current phase, 1 in its first cycle
  assign phase_len = (phase != phase_prev_q) ? LEN_W'(1) :
      (phase_len_q == LEN_MAX) ? LEN_MAX : phase_len_q + 1'b1;

  // Count the dead cycles down from each scan enable edge, with the edge's own session values
  assign rise_now = scan_en_o && !scan_en_prev_q;
  assign fall_now = !scan_en_o && scan_en_prev_q;
  assign rise_left = rise_now ? session_q.dead_post : rise_left_q;
  assign fall_left = fall_now ? session_q.dead_pre : fall_left_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_en_prev_q <= 1'b0;
      rise_left_q    <= '0;
      fall_left_q    <= '0;
    end else begin
      scan_en_prev_q <= scan_en_o;
      rise_left_q    <= (rise_left == '0) ? '0 : rise_left - 1'b1;
      fall_left_q    <= (fall_left == '0) ? '0 : fall_left - 1'b1;
    end
  end

  // Track the session
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      session_q        <= '0;
      phase_prev_q     <= OBL_PHASE_IDLE;
      phase_len_q      <= '0;
      halted_q         <= 1'b0;
      lost_seen_q      <= 1'b0;
      want_q           <= 1'b0;
      since_load_q     <= LEN_MAX;
      cycles_q         <= '0;
      applied_q        <= '0;
      checkpoints_q    <= '0;
      pattern_steps_q  <= '0;
      pattern_shifts_q <= '0;
      final_shifts_q   <= '0;
    end else begin
      phase_prev_q <= phase;
      phase_len_q  <= phase_len;
      want_q       <= want && !stopping;
      since_load_q <= load ? LEN_W'(1) : (since_load_q == LEN_MAX) ? LEN_MAX : since_load_q + 1'b1;
      if (phase == OBL_PHASE_IDLE && go) begin
        session_q        <= cfg_i;
        halted_q         <= 1'b0;
        lost_seen_q      <= 1'b0;
        cycles_q         <= '0;
        applied_q        <= '0;
        checkpoints_q    <= '0;
        pattern_steps_q  <= '0;
        pattern_shifts_q <= '0;
        final_shifts_q   <= '0;
      end else if (phase != OBL_PHASE_IDLE) begin
        halted_q         <= halted_q || stopping;
        lost_seen_q      <= lost_seen_q || lost;
        cycles_q         <= cycles_q + tally_t'(!(phase == OBL_PHASE_LOOP && want_q));
        applied_q        <= applied_q + tally_t'(applied);
        checkpoints_q    <= checkpoints_q + tally_t'(checkpoint);
        pattern_steps_q  <= mask_next ? tally_t'(ring_step) : pattern_steps_q + tally_t'(ring_step);
        pattern_shifts_q <= mask_next ? '0 : pattern_shifts_q + tally_t'(take && !final_unload);
        final_shifts_q   <= final_shifts_q + tally_t'(take && final_unload);
      end
    end
  end

  // Expected lengths of the session configuration
  assign steps_per_pattern = tally_t'(session_q.shift_len) +
      (session_q.mode ? tally_t'(session_q.init_steps) : '0);
  assign pattern_cycles = steps_per_pattern * tally_t'(session_q.shift_div) +
      tally_t'(session_q.dead_pre) + tally_t'(session_q.capture) + tally_t'(session_q.dead_post);
  assign session_cycles = tally_t'(session_q.settle) * 2 +
      tally_t'(session_q.patterns) * pattern_cycles +
      tally_t'(session_q.shift_len) * tally_t'(session_q.shift_div) +
      tally_t'(session_q.dead_pre) + tally_t'(session_q.reset_cycles);
  assign checkpoints_low = (checkpoints_q == '0) ? '0 :
      (checkpoints_q - 1'b1) * tally_t'(session_q.interval);

  // Mission values outside the sequence, in reset and after it
  assert property (@(posedge clk_i) !rst_ni |-> mission);
  assert property (@(posedge clk_i) !rst_ni |=> mission && phase == OBL_PHASE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_IDLE |-> mission);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_IDLE |->
                   !take && !unload && !hold && !load && !ring_step && !want && !applied &&
                   !checkpoint && !mask_next && !finished);

  // Dead cycles around scan enable edges. A pulse with scan enable low is checked against the
  // latest fall only: after an early abort, the rise of the same session can be less than
  // DEAD_POST cycles before the pulses of the core's reset (covered below).
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_clk_en_o |-> fall_left == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) cut_clk_en_o && scan_en_o |->
                   rise_left == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) want && !stopping |=>
                   $stable(scan_en_o) && !cut_clk_en_o);

  // Phases and their core-side values
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_IDLE && go |=>
                   phase == OBL_PHASE_SETTLE && phase_len == LEN_W'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_IDLE && !go |=>
                   phase == OBL_PHASE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase != OBL_PHASE_IDLE && !finished |=>
                   phase != OBL_PHASE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |->
                   phase == OBL_PHASE_STOP || phase == OBL_PHASE_RESET);
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished |=> phase == OBL_PHASE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_loop && (stop || lost) |=>
                   phase == OBL_PHASE_STOP && phase_len == LEN_W'(1));
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_SETTLE |->
                   scan_en_o && !cut_clk_en_o && test_mode_o && cut_rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_LOOP |->
                   test_mode_o && cut_rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_STOP |->
                   !scan_en_o && !cut_clk_en_o && test_mode_o && cut_rst_no);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET |->
                   !scan_en_o && cut_clk_en_o && !cut_rst_no &&
                   (test_mode_o == (phase_len <= LEN_W'(session_q.reset_cycles))));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(test_mode_o) |->
                   !cut_rst_no || lost_seen_q || lost);

  // Phase lengths
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_SETTLE && !stopping &&
                   phase_len != LEN_W'(session_q.settle) |=> phase == OBL_PHASE_SETTLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_SETTLE &&
                   phase_len == LEN_W'(session_q.settle) |=> phase != OBL_PHASE_SETTLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_STOP && finished |->
                   phase_len == LEN_W'(session_q.dead_pre));
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_STOP &&
                   phase_len != LEN_W'(session_q.dead_pre) |=> phase == OBL_PHASE_STOP);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_STOP &&
                   phase_len == LEN_W'(session_q.dead_pre) |->
                   finished == (lost_seen_q || lost));
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET && !lost |->
                   finished == (phase_len == LEN_W'(session_q.reset_cycles) +
                                              LEN_W'(session_q.settle)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET && lost |->
                   finished);

  // Stream steps, waits and ring strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) load |-> ring_step);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_step || want |-> in_loop);
  assert property (@(posedge clk_i) disable iff (!rst_ni) want |-> det && !chan_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_step && det |-> chan_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ring_step && want));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(ring_step && ring_clear));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_seed |->
                   go && phase == OBL_PHASE_IDLE && !ring_clear);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_IDLE && go |->
                   ring_seed || ring_clear);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_clear && phase != OBL_PHASE_IDLE |->
                   mask_next && det);
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_unload && phase == OBL_PHASE_LOOP |->
                   !ring_step && !load && !hold && !want);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ring_step && !det |-> load);

  // A load strobe comes exactly one cycle before its shift
  assert property (@(posedge clk_i) disable iff (!rst_ni) load && !stopping |=> hold || take);
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |->
                   since_load_q < LEN_W'(session_q.shift_div) && !final_unload);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && !final_unload |->
                   since_load_q == LEN_W'(session_q.shift_div));
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |=> hold || take || halted_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(hold && (load || take)));

  // Chain strobes follow the pulses
  assert property (@(posedge clk_i) disable iff (!rst_ni) take == (cut_clk_en_o && scan_en_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> scan_en_o && !cut_clk_en_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) unload |-> take);
  assert property (@(posedge clk_i) disable iff (!rst_ni) final_unload && take |-> unload);
  assert property (@(posedge clk_i) disable iff (!rst_ni) halted_q |->
                   !take && !unload && !hold && !load && !ring_step && !want && !applied &&
                   !checkpoint && !mask_next);
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied |->
                   cut_clk_en_o && !scan_en_o && phase == OBL_PHASE_LOOP);
  assert property (@(posedge clk_i) disable iff (!rst_ni) applied |=> !cut_clk_en_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_next |->
                   $past(take) && !take && !scan_en_o && !final_unload);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_next |->
                   pattern_shifts_q == tally_t'(session_q.shift_len) &&
                   pattern_steps_q == steps_per_pattern);
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_checkpoint ==
                   (checkpoint || (phase == OBL_PHASE_IDLE && go)));
  assert property (@(posedge clk_i) disable iff (!rst_ni) checkpoint |->
                   $past(take, 2) && $past(unload, 2) && !$past(take));
  assert property (@(posedge clk_i) disable iff (!rst_ni) checkpoint && final_unload |->
                   final_shifts_q == tally_t'(session_q.shift_len));

  // Session totals of a loop that ran to its end
  assert property (@(posedge clk_i) disable iff (!rst_ni) finished && !halted_q && !lost |->
                   cycles_q + 1 == session_cycles &&
                   applied_q == tally_t'(session_q.patterns) &&
                   checkpoints_q * tally_t'(session_q.interval) >= tally_t'(session_q.patterns) &&
                   checkpoints_low < tally_t'(session_q.patterns));

  // Exercise waits, stops in every phase and the longest capture
  cover property (@(posedge clk_i) disable iff (!rst_ni) want && !init_pending);
  cover property (@(posedge clk_i) disable iff (!rst_ni) want && init_pending);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_SETTLE && stop && !lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_LOOP && stop && !lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_SETTLE && lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_LOOP && lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_STOP && lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET && lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) applied && session_q.capture == 3'd4);
  cover property (@(posedge clk_i) disable iff (!rst_ni) checkpoint && final_unload);
  cover property (@(posedge clk_i) disable iff (!rst_ni) finished && !halted_q && !lost);
  cover property (@(posedge clk_i) disable iff (!rst_ni) cut_clk_en_o && !scan_en_o &&
                  rise_left != '0);

endmodule

bind obm_lbist_seq obm_lbist_seq_chk u_seq_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cfg_i          (cfg.cfg),
    .go             (ctl.go),
    .stop           (ctl.stop),
    .lost           (ctl.lost),
    .applied        (ctl.applied),
    .checkpoint     (ctl.checkpoint),
    .finished       (ctl.finished),
    .phase          (ctl.phase),
    .ring_seed      (step.seed),
    .ring_clear     (step.clear),
    .ring_step      (step.step),
    .load           (step.load),
    .hold           (step.hold),
    .take           (step.take),
    .unload         (step.unload),
    .mask_next      (step.mask_next),
    .step_checkpoint(step.checkpoint),
    .want           (step.want),
    .chan_valid     (chan.valid),
    .det            (det_q),
    .final_unload   (final_q),
    .init_pending   (init_pending),
    .scan_en_o      (scan_en_o),
    .cut_clk_en_o   (cut_clk_en_o),
    .test_mode_o    (test_mode_o),
    .cut_rst_no     (cut_rst_no)
);
