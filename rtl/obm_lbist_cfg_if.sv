// Register file to every unit: session configuration and static tables

interface obm_lbist_cfg_if #(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned RING_W     = 64,
    parameter int unsigned MISR_W     = 64,
    parameter int unsigned NUM_SIGS   = 8
);
  import obm_lbist_pkg::*;

  // Held steady while a session runs, because writes are refused then
  obl_cfg_t                           cfg;
  logic     [RING_W-1:0]              seed;
  logic     [NUM_CHAINS-1:0]          mask;
  logic     [NUM_SIGS-1:0][MISR_W-1:0] sigs;

  modport regs(output cfg, output seed, output mask, output sigs);

  modport unit(input cfg, input seed, input mask, input sigs);
endinterface
