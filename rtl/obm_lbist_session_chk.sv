// Logic BIST session checks

module obm_lbist_session_chk
  import obm_lbist_pkg::*;
(
    input logic                             clk_i,
    input logic                             rst_ni,
    input logic                             start_take,
    input logic                             abort_now,
    input logic                             stream_error,
    input logic                             fail_stop,
    input logic                             stop_on_fail,
    input logic                             cut_ack_i,
    input logic                             cut_req_o,
    input logic                             done_o,
    input logic                             pass_o,
    input logic                             request_take,
    input logic                             request_leave,
    input logic                             request_timeout,
    input logic                             compare_en,
    input logic                             stopped_q,
    input logic                             lost_q,
    input obl_result_e                      cause_q,
    input logic                             busy,
    input obl_phase_e                       phase,
    input logic                             done,
    input obl_result_e                      result,
    input logic        [OBL_SIG_IDX_W-1:0]  compared,
    input logic        [OBL_SIG_IDX_W-1:0]  failed,
    input logic        [  OBL_COUNT_W-1:0]  cycles,
    input logic                             seq_go,
    input logic                             seq_stop,
    input logic                             seq_lost,
    input logic                             seq_checkpoint,
    input logic                             seq_finished,
    input obl_phase_e                       seq_phase,
    input logic                             stream_flush,
    input logic                             stream_open
);

  logic in_seq;
  logic in_window;

  assign in_seq = (phase == OBL_PHASE_SETTLE) || (phase == OBL_PHASE_LOOP)
      || (phase == OBL_PHASE_STOP) || (phase == OBL_PHASE_RESET);
  assign in_window = (phase == OBL_PHASE_SETTLE) || (phase == OBL_PHASE_LOOP);

  // Four-phase handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_req_o && !$past(cut_req_o) |-> !$past(cut_ack_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_req_o |-> (phase == OBL_PHASE_REQUEST) || in_seq);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_seq |-> cut_req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      cut_req_o |=> cut_req_o || (phase == OBL_PHASE_RELEASE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase == OBL_PHASE_RELEASE |=> (phase == OBL_PHASE_RELEASE) || !$past(cut_ack_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done |-> !$past(cut_ack_i) || $past(phase == OBL_PHASE_CHECK));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_go |-> cut_req_o && cut_ack_i && (phase == OBL_PHASE_REQUEST) && !abort_now);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_go |=> phase == OBL_PHASE_SETTLE);

  // Phase order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase == OBL_PHASE_IDLE |=> (phase == OBL_PHASE_IDLE) || (phase == OBL_PHASE_CHECK));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      phase == OBL_PHASE_CHECK |=> (phase == OBL_PHASE_IDLE) || (phase == OBL_PHASE_REQUEST));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      start_take |=> phase == OBL_PHASE_CHECK);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_finished |=> phase == OBL_PHASE_RELEASE);
  assert property (@(posedge clk_i) disable iff (!rst_ni) busy == (phase != OBL_PHASE_IDLE));

  // Stops and lost acknowledges
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({seq_go, seq_stop, seq_lost}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({request_take, request_leave}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_stop |-> in_window && !stopped_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_lost |-> in_seq && !cut_ack_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) seq_stop |=> phase == OBL_PHASE_STOP);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      in_seq && !cut_ack_i |=> lost_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_stop && abort_now |=> cause_q == OBL_RESULT_ABORTED);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_lost |=> cause_q == OBL_RESULT_ACK_LOST);

  // No compare after a stop
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_en |-> !stopped_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stopped_q && !start_take |=> $stable(compared) && $stable(failed));
  assert property (@(posedge clk_i) disable iff (!rst_ni) failed <= compared);

  // Done and pass
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_o |-> done_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pass_o == (done_o && result == OBL_RESULT_PASSED));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done_o && !$past(done_o) |-> done);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |-> done_o && !busy);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done |=> !done);
  // Skip the cycle after a one-cycle reset, whose $past values predate the reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !done_o && $past(done_o) && $past(rst_ni) |-> phase == OBL_PHASE_CHECK);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      busy |-> !done_o && (result == OBL_RESULT_NONE));
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> result != OBL_RESULT_NONE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      result != $past(result) && $past(rst_ni) |-> done || (phase == OBL_PHASE_CHECK));

  // Each result from its own cause
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && (result == OBL_RESULT_CONFIG_ERROR) |-> $past(phase == OBL_PHASE_CHECK));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && (result == OBL_RESULT_PASSED) |-> (failed == '0) && (compared != '0) && !lost_q
      && (cause_q == OBL_RESULT_NONE));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && (result == OBL_RESULT_FAILED) |-> failed != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && (result == OBL_RESULT_ACK_LOST) |-> lost_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && lost_q |-> result == OBL_RESULT_ACK_LOST);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      done && ((result == OBL_RESULT_CONFIG_ERROR) || (result == OBL_RESULT_ACK_TIMEOUT))
      |-> cycles == '0);

  // Stream window
  assert property (@(posedge clk_i) disable iff (!rst_ni) stream_flush == (phase == OBL_PHASE_CHECK));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      stream_open |-> ((phase == OBL_PHASE_REQUEST) || in_window) && !stopped_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      seq_stop || seq_lost || request_leave |=> !stream_open);

  // Every result
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_PASSED);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_FAILED);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_ABORTED);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_CONFIG_ERROR);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_ACK_TIMEOUT);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_ACK_LOST);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done && result == OBL_RESULT_STREAM_ERROR);

  // Abort in every phase, taken or ignored
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase == OBL_PHASE_CHECK);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase == OBL_PHASE_REQUEST);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && cut_req_o && cut_ack_i
      && phase == OBL_PHASE_REQUEST);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_stop && phase == OBL_PHASE_SETTLE);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_stop && phase == OBL_PHASE_LOOP);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase == OBL_PHASE_STOP);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase == OBL_PHASE_RESET);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_now && phase == OBL_PHASE_RELEASE);

  // Lost acknowledge in every phase
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_lost && seq_phase == OBL_PHASE_SETTLE);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_lost && seq_phase == OBL_PHASE_LOOP);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_lost && seq_phase == OBL_PHASE_STOP);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_lost && seq_phase == OBL_PHASE_RESET);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_lost && stopped_q);

  // Timeouts, stream errors and stops on a failing checkpoint
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_timeout && !request_take);
  cover property (@(posedge clk_i) disable iff (!rst_ni) request_timeout && request_take);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_stop && stream_error && !abort_now);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      seq_stop && fail_stop && !abort_now && !stream_error);
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      fail_stop && stop_on_fail && phase != OBL_PHASE_LOOP);
  cover property (@(posedge clk_i) disable iff (!rst_ni) seq_checkpoint && stopped_q);

endmodule

bind obm_lbist_session obm_lbist_session_chk u_session_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .start_take     (start_take),
    .abort_now      (abort_now),
    .stream_error   (stream_error),
    .fail_stop      (fail_stop),
    .stop_on_fail   (cfg.cfg.stop_on_fail),
    .cut_ack_i      (cut_ack_i),
    .cut_req_o      (cut_req_o),
    .done_o         (done_o),
    .pass_o         (pass_o),
    .request_take   (request_take),
    .request_leave  (request_leave),
    .request_timeout(request_timeout),
    .compare_en     (compare_en),
    .stopped_q      (stopped_q),
    .lost_q         (lost_q),
    .cause_q        (cause_q),
    .busy           (ctl.busy),
    .phase          (ctl.phase),
    .done           (ctl.done),
    .result         (ctl.result),
    .compared       (ctl.compared),
    .failed         (ctl.failed),
    .cycles         (ctl.cycles),
    .seq_go         (seq.go),
    .seq_stop       (seq.stop),
    .seq_lost       (seq.lost),
    .seq_checkpoint (seq.checkpoint),
    .seq_finished   (seq.finished),
    .seq_phase      (seq.phase),
    .stream_flush   (stream.flush),
    .stream_open    (stream.open)
);
