// Logic BIST block test plan cover points

// The bound module imports no package, because this file is compiled ahead of the RTL in
// every logic BIST test build. Phase and result codes are the numbers of the specification.

module obm_lbist_top_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       busy,
    input logic [2:0] phase,
    input logic       done,
    input logic [2:0] result,
    input logic       mode,
    input logic       stop_on_fail,
    input logic [2:0] capture,
    input logic [4:0] shift_div,
    input logic [3:0] init_steps,
    input logic       start_pin,
    input logic       start_reg,
    input logic       abort,
    input logic       cut_req,
    input logic       cut_ack,
    input logic       go,
    input logic       want,
    input logic       word_taken,
    input logic       checkpoint,
    input logic       cfg_write_refused
);

  localparam logic [2:0] REQUEST = 3'd2;
  localparam logic [2:0] SETTLE = 3'd3;
  localparam logic [2:0] LOOP = 3'd4;
  localparam logic [2:0] STOP = 3'd5;
  localparam logic [2:0] RESET = 3'd6;
  localparam logic [2:0] RELEASE = 3'd7;

  // Results
  c_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd1);

  c_failed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd2);

  c_failed_stop_on_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd2 && stop_on_fail);

  c_aborted :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd3);

  c_config_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd4);

  c_ack_timeout :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd5);

  c_ack_lost :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd6);

  c_stream_error :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd7);

  c_deterministic_passed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == 3'd1 && mode);

  // Aborts by phase
  c_abort_request :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && phase == REQUEST);

  c_abort_settle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && phase == SETTLE);

  c_abort_loop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && phase == LOOP);

  c_abort_ignored_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && phase == RESET);

  c_abort_with_ack :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort && phase == REQUEST && cut_req &&
                  cut_ack);

  // Acknowledge lost by phase
  c_lost_settle :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cut_ack && phase == SETTLE);

  c_lost_loop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cut_ack && phase == LOOP);

  c_lost_stop :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cut_ack && phase == STOP);

  c_lost_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) !cut_ack && phase == RESET);

  // Handshake corners
  c_late_ack_in_release :
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == RELEASE && cut_ack && !cut_req);

  c_start_both :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_pin && start_reg);

  // Configurations of a started session
  c_capture_4 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && capture == 3'd4);

  c_shift_div_16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && shift_div == 5'd16);

  c_init_steps_15 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) go && mode && init_steps == 4'd15);

  // Stream
  c_stream_word :
  cover property (@(posedge clk_i) disable iff (!rst_ni) word_taken);

  c_stream_wait :
  cover property (@(posedge clk_i) disable iff (!rst_ni) want);

  c_checkpoint :
  cover property (@(posedge clk_i) disable iff (!rst_ni) checkpoint);

  // Registers
  c_config_write_refused :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cfg_write_refused);

  // Block reset in a session
  c_reset_in_session :
  cover property (@(posedge clk_i) !rst_ni && busy);

endmodule

bind obm_lbist_top obm_lbist_top_cover u_top_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .busy             (ctl.busy),
    .phase            (3'(ctl.phase)),
    .done             (ctl.done),
    .result           (3'(ctl.result)),
    .mode             (cfg.cfg.mode),
    .stop_on_fail     (cfg.cfg.stop_on_fail),
    .capture          (cfg.cfg.capture),
    .shift_div        (cfg.cfg.shift_div),
    .init_steps       (cfg.cfg.init_steps),
    .start_pin        (start_i),
    .start_reg        (ctl.start),
    .abort            (abort_i || ctl.abort),
    .cut_req          (cut_req_o),
    .cut_ack          (cut_ack_i),
    .go               (seq.go),
    .want             (step.want),
    .word_taken       (pd_valid_i && pd_ready_o),
    .checkpoint       (seq.checkpoint),
    .cfg_write_refused(psel_i && penable_i && pready_o && pslverr_o && pwrite_i && ctl.busy)
);
