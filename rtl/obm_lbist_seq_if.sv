// Session to sequencer: the core-side sequence of one session

interface obm_lbist_seq_if;

  // Session to sequencer, one-cycle strobes. Stop and lost are sampled like an abort: the
  // sequencer leaves the loop from the next cycle.
  logic go;
  logic stop;
  logic lost;

  // Sequencer to session, one-cycle strobes
  logic applied;
  logic checkpoint;
  logic finished;

  // Sequencer state: the pattern loop runs (final unload included), or the sequence is
  // past the loop and an abort no longer changes it
  logic in_loop;
  logic ending;

  modport session(
      output go,
      output stop,
      output lost,
      input applied,
      input checkpoint,
      input finished,
      input in_loop,
      input ending
  );

  modport seq(
      input go,
      input stop,
      input lost,
      output applied,
      output checkpoint,
      output finished,
      output in_loop,
      output ending
  );
endinterface
