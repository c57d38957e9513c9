// Session to sequencer: the core-side sequence of one session

interface obm_lbist_seq_if;
  import obm_lbist_pkg::*;

  // Session to sequencer, one-cycle strobes. Go is the cycle that takes the acknowledge.
  // Stop and lost are sampled like an abort: the sequence changes from the next cycle.
  logic       go;
  logic       stop;
  logic       lost;

  // Sequencer to session, one-cycle strobes. Finished is the last cycle before RELEASE.
  logic       applied;
  logic       checkpoint;
  logic       finished;

  // Sequencer phase: SETTLE, LOOP, STOP or RESET while it runs, IDLE otherwise
  obl_phase_e phase;

  modport session(
      output go,
      output stop,
      output lost,
      input applied,
      input checkpoint,
      input finished,
      input phase
  );

  modport seq(
      input go,
      input stop,
      input lost,
      output applied,
      output checkpoint,
      output finished,
      output phase
  );
endinterface
