// Logic BIST compactor

module obm_lbist_compact
  import obm_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned MISR_W     = 64
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
          obm_lbist_cfg_if.unit                      cfg,
          obm_lbist_step_if.compact                  step,
          obm_lbist_mask_if.compact                  mask,
          obm_lbist_sig_if.compact                   sig,
    input logic                     [NUM_CHAINS-1:0] chain_so_i
);

  // Feedback taps of the MISR, leaving out x^0 because bit 0 takes the top bit alone
  localparam logic [OBL_MAX_W-1:0] POLY = obl_poly(MISR_W);
  localparam logic [MISR_W-1:0] FEEDBACK = POLY[MISR_W-1:0] & ~MISR_W'(1);

  // Chains per MISR input, the last row padded with zeros
  localparam int unsigned ROWS = (NUM_CHAINS + MISR_W - 1) / MISR_W;
  localparam int unsigned PADDED = ROWS * MISR_W;

  logic [NUM_CHAINS-1:0] so_q;
  logic [NUM_CHAINS-1:0] unmasked_q;
  logic                  misr_en_q;
  logic [    MISR_W-1:0] misr_q;
  logic [    PADDED-1:0] kept_padded;
  logic [    MISR_W-1:0] misr_in;
  logic [    MISR_W-1:0] misr_next;

  // Register the unmasked chain outputs of a shift pulse. The mask is applied here rather than
  // at the MISR a cycle later, which is the same mask because mask_next never comes with take.
  always_ff @(posedge clk_i) begin
    if (step.take) begin
      so_q <= chain_so_i & unmasked_q;
    end
  end

  // Enable the MISR a cycle after the pulse
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      misr_en_q <= 1'b0;
    end else begin
      misr_en_q <= step.take && step.unload;
    end
  end

  // Switch the active mask after a load. The register holds its inverse, the unmasked chains,
  // which maps to fewer cells than the mask itself.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unmasked_q <= '1;
    end else if (step.mask_next) begin
      unmasked_q <= ~(cfg.cfg.mode ? mask.mask : cfg.mask);
    end
  end

  // Fold the unmasked chains onto the MISR inputs
  assign kept_padded = PADDED'(so_q);

  for (genvar position = 0; position < MISR_W; position++) begin : g_fold
    logic [ROWS-1:0] column;
    for (genvar row = 0; row < ROWS; row++) begin : g_row
      assign column[row] = kept_padded[row*MISR_W+position];
    end
    assign misr_in[position] = ^column;
  end

  // Shift in the folded bits
  assign misr_next = {misr_q[MISR_W-2:0], misr_q[MISR_W-1]} ^
                     (FEEDBACK & {MISR_W{misr_q[MISR_W-1]}}) ^ misr_in;

  // Step the MISR, or clear it after a checkpoint read
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      misr_q <= '0;
    end else if (step.checkpoint) begin
      misr_q <= '0;
    end else if (misr_en_q) begin
      misr_q <= misr_next;
    end
  end

  assign sig.misr = misr_q;

endmodule
