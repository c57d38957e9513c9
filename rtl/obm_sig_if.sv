// Sequencer to signature unit control

interface obm_sig_if;
  import obm_pkg::*;

  logic           start;
  logic           stop;
  logic           busy;
  obm_fail_mask_t fail_mask;
  obm_cmp_e       first_pair;

  modport seq(output start, output stop, input busy, input fail_mask, input first_pair);
  modport sig(input start, input stop, output busy, output fail_mask, output first_pair);
  modport mon(input start, input stop, input busy, input fail_mask, input first_pair);
endinterface
