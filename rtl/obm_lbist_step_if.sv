// Sequencer to decompressor, compactor and stream: per-cycle step strobes

interface obm_lbist_step_if;

  // Ring: each acts at the end of the cycle in which it is high
  logic seed;
  logic clear;
  logic step;

  // Chain inputs at the end of the cycle: load takes the phase shifter of the ring as it is
  // before this cycle's step, else hold keeps them, else they become zero
  logic load;
  logic hold;

  // Chain outputs: take registers chain_so_i in a cycle with a shift pulse, and unload says
  // that the bit belongs to a compacted unload
  logic take;
  logic unload;

  // Mask queue head to the active mask, and MISR read and clear, at the end of the cycle
  logic mask_next;
  logic checkpoint;

  // A step is due in this cycle and waits for channel bits
  logic want;

  modport seq(
      output seed,
      output clear,
      output step,
      output load,
      output hold,
      output take,
      output unload,
      output mask_next,
      output checkpoint,
      output want
  );

  modport decomp(input seed, input clear, input step, input load, input hold);

  modport compact(input take, input unload, input mask_next, input checkpoint);

  modport stream(input step, input want, input mask_next);
endinterface
