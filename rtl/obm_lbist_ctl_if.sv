// Register file to session: commands, state and the result of the latest session

interface obm_lbist_ctl_if #(
    parameter int unsigned MISR_W = 64
);
  import obm_lbist_pkg::*;

  // Commands from CTRL, one-cycle strobes in the cycle after the write
  logic                           start;
  logic                           abort;

  // Session state
  logic                           busy;
  obl_phase_e                     phase;

  // Result, cleared at a session's start and final in the cycle of done
  logic                           done;
  obl_result_e                    result;
  logic        [OBL_PATTERN_W-1:0] applied;
  logic        [  OBL_COUNT_W-1:0] cycles;
  logic        [OBL_SIG_IDX_W-1:0] compared;
  logic        [OBL_SIG_IDX_W-1:0] failed;
  logic        [OBL_SIG_IDX_W-1:0] first_fail;
  logic        [       MISR_W-1:0] fail_sig;

  modport regs(
      output start,
      output abort,
      input busy,
      input phase,
      input done,
      input result,
      input applied,
      input cycles,
      input compared,
      input failed,
      input first_fail,
      input fail_sig
  );

  modport session(
      input start,
      input abort,
      output busy,
      output phase,
      output done,
      output result,
      output applied,
      output cycles,
      output compared,
      output failed,
      output first_fail,
      output fail_sig
  );
endinterface
