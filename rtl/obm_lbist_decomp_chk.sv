// Logic BIST decompressor checks

module obm_lbist_decomp_chk #(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned RING_W     = 64,
    parameter int unsigned NUM_INPUTS = 8
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  mode,
    input logic [    RING_W-1:0] cfg_seed,
    input logic                  step_seed,
    input logic                  step_clear,
    input logic                  step_step,
    input logic                  step_load,
    input logic                  step_hold,
    input logic                  chan_valid,
    input logic [NUM_INPUTS-1:0] chan_bits,
    input logic [    RING_W-1:0] ring_q,
    input logic [NUM_CHAINS-1:0] chain_si_o
);

  // Strobes from the sequencer
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_load && step_hold));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(step_seed && step_clear));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !((step_seed || step_clear) && step_step));
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode && step_step |-> chan_valid);

  // Reset clears the ring and the chain inputs
  assert property (@(posedge clk_i) !rst_ni |=> ring_q == '0 && chain_si_o == '0);

  // Ring moves only on seed, clear or step
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_seed |=> ring_q == $past(cfg_seed));
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_clear |=> ring_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_seed && !step_clear && !step_step
                   |=> $stable(
      ring_q
  ));

  // A free-running ring is seeded, and a nonzero ring never returns to zero
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mode && step_step |-> ring_q != '0);

  // Chain inputs hold or fall to zero between loads
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_hold |=> $stable(chain_si_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !step_load && !step_hold |=>
                   chain_si_o == '0);

  // Exercise injection, free-running shifts and held shifts
  cover property (@(posedge clk_i) disable iff (!rst_ni) mode && step_step && chan_bits != '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) mode && step_step && !step_load);
  cover property (@(posedge clk_i) disable iff (!rst_ni) !mode && step_load && step_step);
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_load ##1 step_hold);
  cover property (@(posedge clk_i) disable iff (!rst_ni) step_clear);

endmodule

bind obm_lbist_decomp obm_lbist_decomp_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .RING_W    (RING_W),
    .NUM_INPUTS(NUM_INPUTS)
) u_decomp_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .mode      (cfg.cfg.mode),
    .cfg_seed  (cfg.seed),
    .step_seed (step.seed),
    .step_clear(step.clear),
    .step_step (step.step),
    .step_load (step.load),
    .step_hold (step.hold),
    .chan_valid(chan.valid),
    .chan_bits (chan.bits),
    .ring_q    (ring_q),
    .chain_si_o(chain_si_o)
);
