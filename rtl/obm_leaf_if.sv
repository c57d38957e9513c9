// Network leaf to sequencer: decoded commands and the tile's events

interface obm_leaf_if;
  import obm_pkg::*;

  // Commands for this array, one-cycle pulses
  logic      start;
  obm_mode_e mode;
  logic      abort;

  // Event, held by the sequencer until taken
  logic      evt_valid;
  logic      evt_ready;
  obm_evt_t  evt;

  modport leaf(
      output start,
      output mode,
      output abort,
      input evt_valid,
      input evt,
      output evt_ready
  );

  modport seq(
      input start,
      input mode,
      input abort,
      output evt_valid,
      output evt,
      input evt_ready
  );
endinterface
