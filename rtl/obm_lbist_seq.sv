// Logic BIST sequencer

module obm_lbist_seq
  import obm_lbist_pkg::*;
#(
    parameter  int unsigned MAX_SHIFT = 1024,
    parameter  bit          DET_EN    = 1'b1,
    localparam int unsigned SHIFT_CW  = obl_log2(MAX_SHIFT + 1)
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
           obm_lbist_cfg_if.unit  cfg,
           obm_lbist_seq_if.seq   ctl,
           obm_lbist_step_if.seq  step,
           obm_lbist_chan_if.sink chan,
    output logic                  scan_en_o,
    output logic                  cut_clk_en_o,
    output logic                  test_mode_o,
    output logic                  cut_rst_no
);

  localparam int unsigned COUNT_W = 8;
  localparam int unsigned INIT_W = 4;

  typedef enum logic [3:0] {
    SEQ_IDLE,
    SEQ_SETTLE,
    SEQ_INIT,
    SEQ_WAIT,
    SEQ_SHIFT,
    SEQ_DEAD_PRE,
    SEQ_CAPTURE,
    SEQ_DEAD_POST,
    SEQ_STOP,
    SEQ_RESET,
    SEQ_RESET_SETTLE
  } seq_state_e;

  // Sequence state
  seq_state_e                     state_q;
  seq_state_e                     state_d;
  logic                           det_q;
  logic                           final_q;
  logic                           compact_q;
  logic                           lost_q;

  // Phase counter, which also divides the steps, and the step and shift counts with their last flags
  logic       [      COUNT_W-1:0] count_q;
  logic                           count_last_q;
  logic       [       INIT_W-1:0] init_left_q;
  logic       [     SHIFT_CW-1:0] shift_left_q;
  logic                           shift_next_last_q;
  logic                           shift_last_q;

  // Pattern and checkpoint counters
  logic       [OBL_PATTERN_W-1:0] pattern_left_q;
  logic                           more_q;
  logic       [OBL_PATTERN_W-1:0] interval_left_q;
  logic                           interval_hit_q;

  // Core-side registers
  logic                           scan_en_q;
  logic                           cut_clk_en_q;
  logic                           test_mode_q;
  logic                           cut_rst_n_q;

  // Registered strobes
  logic                           hold_q;
  logic                           take_q;
  logic                           unload_q;
  logic                           applied_q;
  logic                           mask_next_q;
  logic                           clear_q;
  logic                           checkpoint_arm_q;
  logic                           checkpoint_q;

  // Next-cycle decisions
  logic                           det_cfg;
  logic                           in_loop;
  logic                           halt;
  logic                           lost_take;
  logic                           due;
  logic                           granted;
  logic                           init_pending;
  logic                           count_run;
  logic                           count_step;
  logic                           count_load;
  logic       [      COUNT_W-1:0] count_value;
  logic                           count_value_one;
  logic                           count_last_d;
  logic                           step_start;
  logic                           init_start;
  logic                           shift_start;
  logic                           final_start;
  logic                           load_end;
  logic                           unload_end;
  logic                           pulse_d;

  // Fields set to one
  logic                           settle_one;
  logic                           dead_pre_one;
  logic                           capture_one;
  logic                           dead_post_one;
  logic                           reset_one;
  logic                           shift_div_one;
  logic                           shift_len_one;

  assign det_cfg = DET_EN && cfg.cfg.mode;

  // Flag the fields set to one
  assign settle_one = (cfg.cfg.settle == 8'd1);
  assign dead_pre_one = (cfg.cfg.dead_pre == 4'd1);
  assign capture_one = (cfg.cfg.capture == 3'd1);
  assign dead_post_one = (cfg.cfg.dead_post == 4'd1);
  assign reset_one = (cfg.cfg.reset_cycles == 8'd1);
  assign shift_div_one = (cfg.cfg.shift_div == 5'd1);
  assign shift_len_one = (cfg.cfg.shift_len == OBL_SHIFT_W'(1));

  // Sample stop and lost
  assign in_loop = state_q inside {SEQ_SETTLE, SEQ_INIT, SEQ_WAIT, SEQ_SHIFT, SEQ_DEAD_PRE,
                                   SEQ_CAPTURE, SEQ_DEAD_POST};
  assign halt = in_loop && (ctl.stop || ctl.lost);
  assign lost_take = (state_q != SEQ_IDLE) && ctl.lost;

  // Find a due stream step
  assign init_pending = (init_left_q != '0);
  assign due = ((state_q == SEQ_SETTLE || (state_q == SEQ_DEAD_POST && more_q)) && count_last_q) ||
      (state_q == SEQ_INIT && count_last_q) ||
      (state_q == SEQ_SHIFT && count_last_q && !final_q && !shift_last_q) || (state_q == SEQ_WAIT);
  assign granted = !det_q || chan.valid;

  // Choose the next cycle
  always_comb begin
    state_d         = state_q;
    count_load      = 1'b0;
    count_value     = '0;
    count_value_one = 1'b0;
    step_start      = 1'b0;
    init_start      = 1'b0;
    shift_start     = 1'b0;
    final_start     = 1'b0;
    load_end        = 1'b0;
    unload_end      = 1'b0;

    unique case (state_q)
      SEQ_IDLE: begin
        if (ctl.go) begin
          state_d         = SEQ_SETTLE;
          count_load      = 1'b1;
          count_value     = cfg.cfg.settle;
          count_value_one = settle_one;
        end
      end
      SEQ_SHIFT: begin
        if (count_last_q && shift_last_q) begin
          state_d         = final_q ? SEQ_STOP : SEQ_DEAD_PRE;
          count_load      = 1'b1;
          count_value     = COUNT_W'(cfg.cfg.dead_pre);
          count_value_one = dead_pre_one;
          load_end        = !final_q;
          unload_end      = final_q;
        end else if (count_last_q && final_q) begin
          step_start  = 1'b1;
          shift_start = 1'b1;
        end
      end
      SEQ_DEAD_PRE: begin
        if (count_last_q) begin
          state_d         = SEQ_CAPTURE;
          count_load      = 1'b1;
          count_value     = COUNT_W'(cfg.cfg.capture);
          count_value_one = capture_one;
        end
      end
      SEQ_CAPTURE: begin
        if (count_last_q) begin
          state_d         = SEQ_DEAD_POST;
          count_load      = 1'b1;
          count_value     = COUNT_W'(cfg.cfg.dead_post);
          count_value_one = dead_post_one;
        end
      end
      SEQ_DEAD_POST: begin
        if (count_last_q && !more_q) begin
          state_d     = SEQ_SHIFT;
          step_start  = 1'b1;
          shift_start = 1'b1;
          final_start = 1'b1;
        end
      end
      SEQ_STOP: begin
        if (count_last_q) begin
          state_d         = (lost_q || ctl.lost) ? SEQ_IDLE : SEQ_RESET;
          count_load      = 1'b1;
          count_value     = cfg.cfg.reset_cycles;
          count_value_one = reset_one;
        end
      end
      SEQ_RESET: begin
        if (ctl.lost) begin
          state_d = SEQ_IDLE;
        end else if (count_last_q) begin
          state_d         = SEQ_RESET_SETTLE;
          count_load      = 1'b1;
          count_value     = cfg.cfg.settle;
          count_value_one = settle_one;
        end
      end
      SEQ_RESET_SETTLE: begin
        if (ctl.lost || count_last_q) begin
          state_d = SEQ_IDLE;
        end
      end
      default: ;
    endcase

    // Start the due step, or hold the core with scan enable high in WAIT until the stream has the
    // step's channel bits. The rest of the pattern moves later by the waiting cycles.
    if (due) begin
      if (!granted) begin
        state_d = SEQ_WAIT;
      end else if (init_pending) begin
        state_d    = SEQ_INIT;
        step_start = 1'b1;
        init_start = 1'b1;
      end else begin
        state_d     = SEQ_SHIFT;
        step_start  = 1'b1;
        shift_start = 1'b1;
      end
    end

    // Stop the loop, ahead of every other move
    if (halt) begin
      state_d         = SEQ_STOP;
      count_load      = 1'b1;
      count_value     = COUNT_W'(cfg.cfg.dead_pre);
      count_value_one = dead_pre_one;
    end
  end

  // Precompute the last cycles. The phase counter also divides the shifts, because INIT and
  // SHIFT never overlap a counted phase: every counted phase starts with count_load and every
  // step with step_start.
  assign count_run = state_q inside {SEQ_SETTLE, SEQ_DEAD_PRE, SEQ_CAPTURE, SEQ_DEAD_POST,
                                     SEQ_STOP, SEQ_RESET, SEQ_RESET_SETTLE};
  assign count_step = count_run || (state_q == SEQ_INIT) || (state_q == SEQ_SHIFT);

  always_comb begin
    if (count_load) begin
      count_last_d = count_value_one;
    end else if (step_start) begin
      count_last_d = shift_div_one;
    end else if (count_step) begin
      count_last_d = (count_q == COUNT_W'(2));
    end else begin
      count_last_d = count_last_q;
    end
  end

  assign pulse_d = (state_d == SEQ_SHIFT) && count_last_d;

  // Sequence registers
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q      <= SEQ_IDLE;
      count_last_q <= 1'b0;
    end else begin
      state_q      <= state_d;
      count_last_q <= count_last_d;
    end
  end

  // The count is loaded before every phase and step, so it is not reset
  always_ff @(posedge clk_i) begin
    if (count_load) begin
      count_q <= count_value;
    end else if (step_start) begin
      count_q <= COUNT_W'(cfg.cfg.shift_div);
    end else if (count_step) begin
      count_q <= count_q - 1'b1;
    end
  end

  // Session flags
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      det_q     <= 1'b0;
      final_q   <= 1'b0;
      compact_q <= 1'b0;
      lost_q    <= 1'b0;
    end else if (state_q == SEQ_IDLE) begin
      det_q     <= det_cfg;
      final_q   <= 1'b0;
      compact_q <= 1'b0;
      lost_q    <= 1'b0;
    end else begin
      final_q   <= final_q || final_start;
      compact_q <= compact_q || load_end;
      lost_q    <= lost_q || lost_take;
    end
  end

  // Count init steps and shifts. The counts are loaded in SEQ_IDLE, which the reset enters, so
  // only their flags are reset.
  always_ff @(posedge clk_i) begin
    if (state_q == SEQ_IDLE || load_end) begin
      init_left_q  <= det_cfg ? cfg.cfg.init_steps : '0;
      shift_left_q <= SHIFT_CW'(cfg.cfg.shift_len);
    end else begin
      if (init_start) begin
        init_left_q <= init_left_q - 1'b1;
      end
      if (shift_start) begin
        shift_left_q <= shift_left_q - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shift_next_last_q <= 1'b0;
      shift_last_q      <= 1'b0;
    end else if (state_q == SEQ_IDLE || load_end) begin
      shift_next_last_q <= shift_len_one;
      shift_last_q      <= 1'b0;
    end else if (shift_start) begin
      shift_next_last_q <= (shift_left_q == SHIFT_CW'(2));
      shift_last_q      <= shift_next_last_q;
    end
  end

  // Count patterns and checkpoint intervals. Each count changes at the end of a load, and its
  // flag is registered from the count a cycle later, long before a gap or the next load needs it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      more_q         <= 1'b0;
      interval_hit_q <= 1'b0;
    end else begin
      more_q         <= (pattern_left_q != '0);
      interval_hit_q <= (interval_left_q == OBL_PATTERN_W'(1));
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == SEQ_IDLE) begin
      pattern_left_q  <= cfg.cfg.patterns;
      interval_left_q <= cfg.cfg.interval;
    end else if (load_end) begin
      pattern_left_q <= pattern_left_q - 1'b1;
      if (compact_q) begin
        interval_left_q <= interval_hit_q ? cfg.cfg.interval : interval_left_q - 1'b1;
      end
    end
  end

  // Drive the core
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      scan_en_q    <= 1'b0;
      cut_clk_en_q <= 1'b1;
      test_mode_q  <= 1'b0;
      cut_rst_n_q  <= 1'b1;
    end else begin
      scan_en_q <= state_d inside {SEQ_SETTLE, SEQ_INIT, SEQ_WAIT, SEQ_SHIFT, SEQ_DEAD_POST};
      cut_clk_en_q <= pulse_d ||
          (state_d inside {SEQ_IDLE, SEQ_CAPTURE, SEQ_RESET, SEQ_RESET_SETTLE});
      test_mode_q <= !(state_d inside {SEQ_IDLE, SEQ_RESET_SETTLE});
      cut_rst_n_q <= !(state_d inside {SEQ_RESET, SEQ_RESET_SETTLE});
    end
  end

  // Hand the core back at once in a block reset
  assign scan_en_o    = scan_en_q && rst_ni;
  assign cut_clk_en_o = cut_clk_en_q || !rst_ni;
  assign test_mode_o  = test_mode_q && rst_ni;
  assign cut_rst_no   = cut_rst_n_q || !rst_ni;

  // Register the strobes
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      hold_q           <= 1'b0;
      take_q           <= 1'b0;
      unload_q         <= 1'b0;
      applied_q        <= 1'b0;
      mask_next_q      <= 1'b0;
      clear_q          <= 1'b0;
      checkpoint_arm_q <= 1'b0;
      checkpoint_q     <= 1'b0;
    end else begin
      hold_q           <= (state_d == SEQ_SHIFT) && !count_last_d && !final_q && !final_start;
      take_q           <= pulse_d;
      unload_q         <= pulse_d && compact_q;
      applied_q        <= (state_d == SEQ_CAPTURE) && count_last_d;
      mask_next_q      <= load_end && !halt;
      clear_q          <= load_end && det_q && !halt;
      checkpoint_arm_q <= ((load_end && compact_q && interval_hit_q) || unload_end) && !halt;
      checkpoint_q     <= checkpoint_arm_q && !halt && !lost_take;
    end
  end

  // Ring strobes
  assign step.seed = (state_q == SEQ_IDLE) && ctl.go && !det_cfg;
  assign step.clear = ((state_q == SEQ_IDLE) && ctl.go && det_cfg) || clear_q;
  assign step.step = due && granted;
  assign step.load = due && granted && !init_pending;
  assign step.want = due && !granted;

  // Chain strobes
  assign step.hold = hold_q;
  assign step.take = take_q;
  assign step.unload = unload_q;
  assign step.mask_next = mask_next_q;

  // Clear the MISR in the go cycle as well, without a compare, because a stopped session leaves
  // its partial unloads in it
  assign step.checkpoint = checkpoint_q || ((state_q == SEQ_IDLE) && ctl.go);

  // Session strobes
  assign ctl.applied = applied_q;
  assign ctl.checkpoint = checkpoint_q;
  assign ctl.finished = (state_q == SEQ_STOP && count_last_q && (lost_q || ctl.lost)) ||
      (state_q == SEQ_RESET && ctl.lost) ||
      (state_q == SEQ_RESET_SETTLE && (ctl.lost || count_last_q));

  always_comb begin
    unique case (state_q)
      SEQ_IDLE: ctl.phase = OBL_PHASE_IDLE;
      SEQ_SETTLE: ctl.phase = OBL_PHASE_SETTLE;
      SEQ_STOP: ctl.phase = OBL_PHASE_STOP;
      SEQ_RESET, SEQ_RESET_SETTLE: ctl.phase = OBL_PHASE_RESET;
      default: ctl.phase = OBL_PHASE_LOOP;
    endcase
  end

endmodule
