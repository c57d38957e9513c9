// Logic BIST session control

module obm_lbist_session
  import obm_lbist_pkg::*;
#(
    parameter int unsigned MAX_SHIFT = 1024,
    parameter int unsigned RING_W    = 64,
    parameter int unsigned MISR_W    = 64,
    parameter int unsigned NUM_SIGS  = 8,
    parameter bit          DET_EN    = 1'b1
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
           obm_lbist_cfg_if.unit           cfg,
           obm_lbist_ctl_if.session        ctl,
           obm_lbist_seq_if.session        seq,
           obm_lbist_sig_if.session        sig,
           obm_lbist_stream_if.session     stream,
    input  logic                           start_i,
    input  logic                           abort_i,
    input  logic                           cut_ack_i,
    output logic                           cut_req_o,
    output logic                           done_o,
    output logic                           pass_o
);

  localparam int unsigned LIMIT_W = OBL_PATTERN_W + OBL_SIG_IDX_W;
  localparam int unsigned TIMEOUT_W = 16;

  typedef enum logic [2:0] {
    SESSION_IDLE,
    SESSION_CHECK,
    SESSION_REQUEST,
    SESSION_RUN,
    SESSION_RELEASE
  } state_e;

  state_e                          state_q;
  logic                            start_prev_q;
  logic                            req_q;
  logic                            stopped_q;
  logic                            lost_q;
  obl_result_e                     cause_q;

  logic                            mismatch_q;
  logic        [OBL_SIG_IDX_W-1:0] compared_q;
  logic        [OBL_SIG_IDX_W-1:0] failed_q;
  logic        [OBL_SIG_IDX_W-1:0] first_fail_q;
  logic        [       MISR_W-1:0] fail_sig_q;
  logic        [OBL_PATTERN_W-1:0] applied_q;
  logic        [  OBL_COUNT_W-1:0] cycles_q;

  logic                            done_q;
  logic                            done_pulse_q;
  logic                            pass_q;
  obl_result_e                     result_q;

  logic                            start_take;
  logic                            check_fail;
  logic                            abort_now;
  logic                            stream_error;
  logic                            fail_stop;
  logic                            config_error;
  logic        [      LIMIT_W-1:0] checkpoint_limit;
  logic                            seq_window;
  logic                            seq_held;
  logic                            lost_now;
  logic                            stop_now;
  obl_result_e                     stop_cause;
  logic                            request_take;
  logic                            request_timeout;
  logic                            request_leave;
  logic                            compare_en;
  logic                            sig_match;
  logic        [     NUM_SIGS-1:0] sig_sel;
  logic        [       MISR_W-1:0] expected;
  logic                            fail_seen;
  obl_result_e                     end_result;
  logic                            session_end;

  // Start requests
  assign start_take = (state_q == SESSION_IDLE) && ((start_i && !start_prev_q) || ctl.start);

  // Stop causes
  assign abort_now = abort_i || ctl.abort;
  assign stream_error = stream.header_error || stream.starved;
  assign fail_stop = mismatch_q && cfg.cfg.stop_on_fail;

  // Configuration check
  assign checkpoint_limit = LIMIT_W'(cfg.cfg.interval) * LIMIT_W'(NUM_SIGS);

  always_comb begin
    config_error = 1'b0;
    if (cfg.cfg.shift_len == '0 || 32'(cfg.cfg.shift_len) > MAX_SHIFT) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.patterns == '0 || 32'(cfg.cfg.patterns) > OBL_MAX_PATTERNS) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.interval == '0 || LIMIT_W'(cfg.cfg.patterns) > checkpoint_limit) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.capture == '0 || cfg.cfg.capture > 3'd4) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.dead_pre == '0 || cfg.cfg.dead_post == '0) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.shift_div == '0 || cfg.cfg.shift_div > 5'd16) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.reset_cycles == '0 || cfg.cfg.settle < 8'(cfg.cfg.dead_post)) begin
      config_error = 1'b1;
    end
    if (cfg.cfg.mode && !DET_EN) begin
      config_error = 1'b1;
    end
    if (!cfg.cfg.mode && cfg.seed[RING_W-1:0] == '0) begin
      config_error = 1'b1;
    end
  end

  // End the session in CHECK
  assign check_fail = abort_now || stream_error || config_error;

  // Sequencer phases that take a stop or a lost acknowledge
  assign seq_window = (state_q == SESSION_RUN)
      && (seq.phase == OBL_PHASE_SETTLE || seq.phase == OBL_PHASE_LOOP);
  assign seq_held = (state_q == SESSION_RUN) && (seq.phase != OBL_PHASE_IDLE);

  // Route stops in the cycle they are sampled, lost ahead of every other cause
  assign lost_now = seq_held && !cut_ack_i && !lost_q;
  assign stop_now = seq_window && !stopped_q && !lost_now && (abort_now || stream_error || fail_stop);

  always_comb begin
    if (abort_now) begin
      stop_cause = OBL_RESULT_ABORTED;
    end else if (stream_error) begin
      stop_cause = OBL_RESULT_STREAM_ERROR;
    end else begin
      stop_cause = OBL_RESULT_FAILED;
    end
  end

  // Request outcome, the abort ahead of the acknowledge and the acknowledge ahead of the timeout
  assign request_take = (state_q == SESSION_REQUEST) && req_q && cut_ack_i && !abort_now
      && !stream_error;
  assign request_timeout = (state_q == SESSION_REQUEST) && (cfg.cfg.ack_timeout != '0)
      && (cycles_q[TIMEOUT_W-1:0] == cfg.cfg.ack_timeout);
  assign request_leave = (state_q == SESSION_REQUEST)
      && (abort_now || stream_error || (request_timeout && !request_take));

  assign seq.go = request_take;
  assign seq.stop = stop_now;
  assign seq.lost = lost_now;

  // Result of a session that ends in RELEASE
  always_comb begin
    if (cause_q != OBL_RESULT_NONE) begin
      end_result = cause_q;
    end else if (failed_q != '0) begin
      end_result = OBL_RESULT_FAILED;
    end else begin
      end_result = OBL_RESULT_PASSED;
    end
  end

  assign session_end = (state_q == SESSION_RELEASE) && !cut_ack_i;

  // Session sequence and handshake
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= SESSION_IDLE;
      start_prev_q <= 1'b0;
      req_q        <= 1'b0;
      stopped_q    <= 1'b0;
      lost_q       <= 1'b0;
      cause_q      <= OBL_RESULT_NONE;
      done_q       <= 1'b0;
      done_pulse_q <= 1'b0;
      pass_q       <= 1'b0;
      result_q     <= OBL_RESULT_NONE;
    end else begin
      start_prev_q <= start_i;
      done_pulse_q <= 1'b0;

      case (state_q)
        SESSION_IDLE: begin
          if (start_take) begin
            state_q   <= SESSION_CHECK;
            stopped_q <= 1'b0;
            lost_q    <= 1'b0;
            cause_q   <= OBL_RESULT_NONE;
            done_q    <= 1'b0;
            pass_q    <= 1'b0;
            result_q  <= OBL_RESULT_NONE;
          end
        end

        // End at once on an abort or a bad configuration, else raise the request
        SESSION_CHECK: begin
          if (check_fail) begin
            state_q      <= SESSION_IDLE;
            done_q       <= 1'b1;
            done_pulse_q <= 1'b1;
            if (abort_now) begin
              result_q <= OBL_RESULT_ABORTED;
            end else if (stream_error) begin
              result_q <= OBL_RESULT_STREAM_ERROR;
            end else begin
              result_q <= OBL_RESULT_CONFIG_ERROR;
            end
          end else begin
            state_q <= SESSION_REQUEST;
            req_q   <= !cut_ack_i;
          end
        end

        SESSION_REQUEST: begin
          if (request_take) begin
            state_q <= SESSION_RUN;
          end else if (request_leave) begin
            state_q   <= SESSION_RELEASE;
            req_q     <= 1'b0;
            stopped_q <= 1'b1;
            if (abort_now) begin
              cause_q <= OBL_RESULT_ABORTED;
            end else if (stream_error) begin
              cause_q <= OBL_RESULT_STREAM_ERROR;
            end else begin
              cause_q <= OBL_RESULT_ACK_TIMEOUT;
            end
          end else begin
            req_q <= req_q || !cut_ack_i;
          end
        end

        // The first cause stays, except that a lost acknowledge overrides it
        SESSION_RUN: begin
          if (lost_now) begin
            lost_q    <= 1'b1;
            stopped_q <= 1'b1;
            cause_q   <= OBL_RESULT_ACK_LOST;
          end else if (stop_now) begin
            stopped_q <= 1'b1;
            cause_q   <= stop_cause;
          end
          if (seq.finished) begin
            state_q <= SESSION_RELEASE;
            req_q   <= 1'b0;
          end
        end

        SESSION_RELEASE: begin
          if (session_end) begin
            state_q      <= SESSION_IDLE;
            done_q       <= 1'b1;
            done_pulse_q <= 1'b1;
            pass_q       <= (end_result == OBL_RESULT_PASSED);
            result_q     <= end_result;
          end
        end

        default: begin
          state_q <= SESSION_IDLE;
        end
      endcase
    end
  end

  // Select the expected signature of the next checkpoint. Index 0 also takes the counts at and
  // above NUM_SIGS, which the configuration check keeps from any compare.
  for (genvar i = 0; i < NUM_SIGS; i++) begin : g_sig_sel
    if (i == 0) begin : g_first
      assign sig_sel[i] = (compared_q == '0) || (32'(compared_q) >= NUM_SIGS);
    end else begin : g_other
      assign sig_sel[i] = (compared_q == OBL_SIG_IDX_W'(i));
    end
  end

  always_comb begin
    expected = '0;
    for (int unsigned i = 0; i < NUM_SIGS; i++) expected |= cfg.sigs[i] & {MISR_W{sig_sel[i]}};
  end

  // Compare at the checkpoint strobe, never after a stop
  assign compare_en = seq.checkpoint && (state_q == SESSION_RUN) && !stopped_q;
  assign sig_match  = (sig.misr == expected);

  // Count the REQUEST cycles for the acknowledge timeout in cycles_q as well, because CYCLES
  // starts only at SETTLE. The count is 1 in the first REQUEST cycle, reads 0 in REQUEST and is
  // cleared when the session leaves CHECK or REQUEST.
  logic cycles_step;
  logic cycles_load;

  assign cycles_step = (state_q == SESSION_CHECK) || (state_q == SESSION_REQUEST) ||
      ((state_q == SESSION_RUN) && (cycles_q != '1));
  assign cycles_load = ((state_q == SESSION_CHECK) && check_fail) || request_take || request_leave;

  // Session counters, cleared by the start
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mismatch_q   <= 1'b0;
      compared_q   <= '0;
      failed_q     <= '0;
      first_fail_q <= '0;
      applied_q    <= '0;
      cycles_q     <= '0;
    end else if (start_take) begin
      mismatch_q   <= 1'b0;
      compared_q   <= '0;
      failed_q     <= '0;
      first_fail_q <= '0;
      applied_q    <= '0;
      cycles_q     <= '0;
    end else begin
      mismatch_q <= compare_en && !sig_match;

      if (compare_en) begin
        compared_q <= compared_q + 1'b1;
        if (!sig_match) begin
          failed_q <= failed_q + 1'b1;
          if (failed_q == '0) begin
            first_fail_q <= compared_q;
          end
        end
      end

      if (seq.applied && state_q == SESSION_RUN) begin
        applied_q <= applied_q + 1'b1;
      end

      if (cycles_load) begin
        cycles_q <= '0;
      end else if (cycles_step) begin
        cycles_q <= cycles_q + 1'b1;
      end
    end
  end

  // Keep the MISR of the first failing checkpoint. The register follows the MISR until then and is
  // not reset, because it is shown only while failed_q is nonzero.
  assign fail_seen = (failed_q != '0);

  always_ff @(posedge clk_i) begin
    if (!fail_seen) begin
      fail_sig_q <= sig.misr;
    end
  end

  // Decode the stream window from registers only, so that pd_ready_o has no path from an input
  assign stream.flush = (state_q == SESSION_CHECK);
  assign stream.open = cfg.cfg.mode && !stopped_q && ((state_q == SESSION_REQUEST) || seq_window);

  // Status and results
  always_comb begin
    case (state_q)
      SESSION_CHECK:   ctl.phase = OBL_PHASE_CHECK;
      SESSION_REQUEST: ctl.phase = OBL_PHASE_REQUEST;
      SESSION_RUN:     ctl.phase = seq.phase;
      SESSION_RELEASE: ctl.phase = OBL_PHASE_RELEASE;
      default:         ctl.phase = OBL_PHASE_IDLE;
    endcase
  end

  assign ctl.busy       = (state_q != SESSION_IDLE);
  assign ctl.done       = done_pulse_q;
  assign ctl.result     = result_q;
  assign ctl.applied    = applied_q;
  assign ctl.cycles     = (state_q == SESSION_REQUEST) ? '0 : cycles_q;
  assign ctl.compared   = compared_q;
  assign ctl.failed     = failed_q;
  assign ctl.first_fail = first_fail_q;
  assign ctl.fail_sig   = fail_sig_q & {MISR_W{fail_seen}};

  assign cut_req_o = req_q;
  assign done_o    = done_q;
  assign pass_o    = pass_q;

endmodule
