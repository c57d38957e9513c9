// Register file to the loader, the analyzer and the fuse controller

interface obm_repair_ctl_if;
  import obm_repair_pkg::*;

  // Commands from software, one-cycle strobes, at most one per cycle
  logic              cmd_chain_load;
  logic              cmd_program;
  logic              cmd_clear;
  logic              unlocked;
  obr_fuse_timing_t  timing;

  // Loader state
  obr_loader_state_e lstate;
  logic              ready;
  logic [15:0]       fuse_next;
  logic              hold;

  // Analyzer state: busy covers open and closing slots, records in the pipeline and a record
  // accepted in this cycle
  logic [4:0]        slots_open;
  logic              ana_busy;

  // Events, one-cycle strobes
  obr_err_t          err_loader;
  obr_err_t          err_ana;
  logic              evt_done;
  logic              evt_chain_load;
  logic              evt_record;
  logic              evt_verify_fail;
  logic              evt_analysis;
  logic              evt_unrepairable;

  modport regs(
      output cmd_chain_load,
      output cmd_program,
      output cmd_clear,
      output unlocked,
      output timing,
      input lstate,
      input ready,
      input fuse_next,
      input slots_open,
      input err_loader,
      input err_ana,
      input evt_done,
      input evt_chain_load,
      input evt_record,
      input evt_verify_fail,
      input evt_analysis,
      input evt_unrepairable
  );

  modport loader(
      input cmd_chain_load,
      input cmd_program,
      input unlocked,
      output lstate,
      output ready,
      output fuse_next,
      output hold,
      input ana_busy,
      output err_loader,
      output evt_done,
      output evt_chain_load,
      output evt_record,
      output evt_verify_fail
  );

  modport analyzer(
      input cmd_clear,
      input hold,
      output slots_open,
      output ana_busy,
      output err_ana,
      output evt_analysis,
      output evt_unrepairable
  );

  modport fuse(input timing);
endinterface
