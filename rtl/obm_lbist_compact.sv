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
  logic [NUM_CHAINS-1:0] active_mask_q;
  logic                  misr_en_q;
  logic [    MISR_W-1:0] misr_q;
  logic [NUM_CHAINS-1:0] kept;
  logic [    PADDED-1:0] kept_padded;
  logic [    MISR_W-1:0] misr_in;
  logic [    MISR_W-1:0] misr_next;

  // Register the chain outputs of a shift pulse and enable the MISR a cycle later
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      so_q      <= '0;
      misr_en_q <= 1'b0;
    end else begin
      misr_en_q <= step.take && step.unload;
      if (step.take) begin
        so_q <= chain_so_i;
      end
    end
  end

  // Switch the active mask after a load
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_mask_q <= '0;
    end else if (step.mask_next) begin
      active_mask_q <= cfg.cfg.mode ? mask.mask : cfg.mask;
    end
  end

  // Fold the unmasked chains onto the MISR inputs
  assign kept        = so_q & ~active_mask_q;
  assign kept_padded = PADDED'(kept);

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
