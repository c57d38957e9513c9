// Logic BIST decompressor

module obm_lbist_decomp
  import obm_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned RING_W     = 64,
    parameter int unsigned NUM_INPUTS = 8
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
           obm_lbist_cfg_if.unit                     cfg,
           obm_lbist_step_if.decomp                  step,
           obm_lbist_chan_if.sink                    chan,
    output logic                    [NUM_CHAINS-1:0] chain_si_o
);

  // Feedback taps of the ring, leaving out x^0 because bit 0 takes the top bit alone
  localparam logic [OBL_MAX_W-1:0] POLY = obl_poly(RING_W);
  localparam logic [RING_W-1:0] FEEDBACK = POLY[RING_W-1:0] & ~RING_W'(1);

  logic [    RING_W-1:0] ring_q;
  logic [    RING_W-1:0] ring_shifted;
  logic [    RING_W-1:0] injection;
  logic [    RING_W-1:0] ring_next;
  logic [NUM_CHAINS-1:0] phase_out;
  logic                  inject_en;

  // Rotate the ring and fold in the top bit
  assign ring_shifted = {ring_q[RING_W-2:0], ring_q[RING_W-1]} ^
                        (FEEDBACK & {RING_W{ring_q[RING_W-1]}});

  // Place the channel bits on their injectors
  assign inject_en = cfg.cfg.mode;

  always_comb begin
    injection = '0;
    for (int unsigned channel = 0; channel < NUM_INPUTS; channel++) begin
      injection[obl_injector(RING_W, NUM_INPUTS, channel)] = chan.bits[channel] & inject_en;
    end
  end

  assign ring_next = ring_shifted ^ injection;

  // Seed, clear or step the ring
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ring_q <= '0;
    end else if (step.seed) begin
      ring_q <= cfg.seed;
    end else if (step.clear) begin
      ring_q <= '0;
    end else if (step.step) begin
      ring_q <= ring_next;
    end
  end

  // Tap the ring three times per chain
  for (genvar chain = 0; chain < NUM_CHAINS; chain++) begin : g_phase
    localparam int unsigned TAP0 = obl_tap(RING_W, chain, 0);
    localparam int unsigned TAP1 = obl_tap(RING_W, chain, 1);
    localparam int unsigned TAP2 = obl_tap(RING_W, chain, 2);
    assign phase_out[chain] = ring_q[TAP0] ^ ring_q[TAP1] ^ ring_q[TAP2];
  end

  // Load, hold or zero the chain inputs
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      chain_si_o <= '0;
    end else if (step.load) begin
      chain_si_o <= phase_out;
    end else if (!step.hold) begin
      chain_si_o <= '0;
    end
  end

endmodule
