// Compactor to session: the MISR value at a checkpoint

interface obm_lbist_sig_if #(
    parameter int unsigned MISR_W = 64
);

  // Valid in the cycle of the checkpoint strobe, before the clear
  logic [MISR_W-1:0] misr;

  modport compact(output misr);

  modport session(input misr);
endinterface
