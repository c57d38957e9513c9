// Logic BIST system agent

`ifndef OBM_LBIST_SYS_AGENT_SVH
`define OBM_LBIST_SYS_AGENT_SVH

// System side of the core handshake
interface obm_lbist_handshake_if (
    input logic clk
);
  logic    rst_n;
  logic    cut_req;
  logic    cut_ack;
  logic    test_mode;
  longint  session_cycle;
endinterface

// Answers cut_req_o on the falling edge, so the block samples the acknowledge at the next rising
// edge. A latency of 0 answers in the cycle of the change, a latency of n in the n-th cycle after.
class obm_lbist_sys_agent;
  typedef enum int {
    SYS_IDLE,
    SYS_RISING,
    SYS_GRANTED,
    SYS_FALLING,
    SYS_DROPPED
  } state_e;

  virtual obm_lbist_handshake_if vif;
  string                   name;

  // Latency ranges in cycles
  int unsigned             rise_min;
  int unsigned             rise_max;
  int unsigned             fall_min;
  int unsigned             fall_max;

  // Faults: no answer, a fixed late answer, a drop at a session cycle
  bit                      silent;
  int                      late_rise;
  longint                  drop_at;

  state_e                  state;
  bit                      committed;
  int unsigned             countdown;
  int unsigned             lost_wait;
  int unsigned             grants;
  int unsigned             late_grants;
  int unsigned             drops;
  int unsigned             errors;
  bit                      verbose;

  function new(virtual obm_lbist_handshake_if vif, string name = "sys");
    this.vif = vif;
    this.name = name;
    rise_min = 1;
    rise_max = 4;
    fall_min = 1;
    fall_max = 4;
    late_rise = -1;
    drop_at = -1;
    silent = 1'b0;
    state = SYS_IDLE;
    committed = 1'b0;
    countdown = 0;
    lost_wait = 0;
    grants = 0;
    late_grants = 0;
    drops = 0;
    errors = 0;
    verbose = 1'b0;
  endfunction

  // Back to prompt, four-phase correct answers
  function automatic void normal(int unsigned rise_lo = 1, int unsigned rise_hi = 4,
                                 int unsigned fall_lo = 1, int unsigned fall_hi = 4);
    rise_min = rise_lo;
    rise_max = rise_hi;
    fall_min = fall_lo;
    fall_max = fall_hi;
    silent = 1'b0;
    late_rise = -1;
    drop_at = -1;
  endfunction

  // Raise the acknowledge a fixed number of cycles after the request rose, even when the request
  // has been withdrawn by then
  function automatic void late(int unsigned cycles);
    late_rise = int'(cycles);
  endfunction

  // Lower the acknowledge in one session cycle, the block has the core from cycle 0
  function automatic void drop(longint session_cycle);
    drop_at = session_cycle;
  endfunction

  function automatic int unsigned draw(int unsigned low, int unsigned high);
    return high > low ? low + ($urandom % (high - low + 1)) : low;
  endfunction

  function automatic void note(string text);
    if (verbose) $display("[%0t] %s: %s", $time, name, text);
  endfunction

  function automatic void error(string text);
    errors++;
    $display("[%0t] %s ERROR: %s", $time, name, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at %0t", name, $time));
  endfunction

  // Hold the acknowledge low and forget the request, for a block reset
  function automatic void clear();
    state = SYS_IDLE;
    committed = 1'b0;
    vif.cut_ack = 1'b0;
  endfunction

  task automatic run();
    /* verilator no_inline_task */
    vif.cut_ack = 1'b0;
    forever begin
      @(negedge vif.clk);
      step();
    end
  endtask

  // One cycle of the answer, seen after the block's outputs have settled
  function automatic void step();
    // Drop in the chosen session cycle
    if (drop_at >= 0 && vif.session_cycle == drop_at && vif.cut_ack) begin
      vif.cut_ack = 1'b0;
      state = SYS_DROPPED;
      lost_wait = 0;
      drops++;
      note($sformatf("acknowledge dropped in session cycle %0d", drop_at));
      drop_at = -1;
      return;
    end

    case (state)
      SYS_IDLE: begin
        if (vif.cut_req && !silent) begin
          committed = late_rise >= 0;
          countdown = committed ? int'(late_rise) : draw(rise_min, rise_max);
          state = SYS_RISING;
        end
      end

      SYS_RISING: begin
        if (countdown > 0) countdown--;
      end

      SYS_GRANTED: begin
        if (!vif.cut_req) begin
          countdown = draw(fall_min, fall_max);
          state = SYS_FALLING;
        end
      end

      SYS_FALLING: begin
        if (countdown > 0) countdown--;
      end

      // The block gives the core back within its STOP and RESET phases, far below 1,000 cycles
      SYS_DROPPED: begin
        lost_wait++;
        if (!vif.cut_req) state = SYS_IDLE;
        else if (lost_wait == 1000) error("cut_req_o still high 1,000 cycles after the acknowledge fell");
      end

      default: ;
    endcase

    // Request withdrawn before the answer: a prompt system gives up, a late one answers anyway
    if (state == SYS_RISING && !vif.cut_req && !committed) state = SYS_IDLE;

    if (state == SYS_RISING && countdown == 0) begin
      vif.cut_ack = 1'b1;
      state = SYS_GRANTED;
      if (vif.cut_req) grants++;
      else late_grants++;
      note(vif.cut_req ? "acknowledge raised" : "late acknowledge raised after the withdrawal");
    end
    if (state == SYS_FALLING && countdown == 0) begin
      vif.cut_ack = 1'b0;
      state = SYS_IDLE;
      note("acknowledge lowered");
      // The request may already be up again, answer it from the next cycle
    end
  endfunction
endclass

`endif
