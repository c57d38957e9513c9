// Logic BIST compactor checks

module obm_lbist_compact_chk #(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned MISR_W     = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  mode,
    input logic                  take,
    input logic                  unload,
    input logic                  mask_next,
    input logic                  checkpoint,
    input logic                  mask_valid,
    input logic                  misr_en_q,
    input logic [NUM_CHAINS-1:0] active_mask_q,
    input logic [    MISR_W-1:0] misr_q,
    input logic [    MISR_W-1:0] sig_misr
);

  // Strobes from the sequencer
  assert property (@(posedge clk_i) disable iff (!rst_ni) unload |-> take);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode && mask_next |-> mask_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mask_next |-> !take);

  // No MISR update is due in a checkpoint cycle, because the clear would drop it
  assert property (@(posedge clk_i) disable iff (!rst_ni) checkpoint |-> !misr_en_q);

  // Reset clears the MISR, its enable and the active mask
  assert property (@(posedge clk_i) !rst_ni |=> misr_q == '0 && !misr_en_q && active_mask_q == '0);

  // Enable trails take and unload by one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) take && unload |=> misr_en_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(take && unload) |=> !misr_en_q);

  // MISR clears after a checkpoint and holds without an enable
  assert property (@(posedge clk_i) disable iff (!rst_ni) checkpoint |=> misr_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !checkpoint && !misr_en_q |=> $stable(
      misr_q
  ));
  assert property (@(posedge clk_i) sig_misr == misr_q);

  // Active mask changes only on mask_next
  assert property (@(posedge clk_i) disable iff (!rst_ni) !mask_next |=> $stable(active_mask_q));

  // Exercise masked unloads, checkpoints and stream masks
  cover property (@(posedge clk_i) disable iff (!rst_ni) misr_en_q && active_mask_q != '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) checkpoint && misr_q != '0);
  cover property (@(posedge clk_i) disable iff (!rst_ni) mode && mask_next);
  cover property (@(posedge clk_i) disable iff (!rst_ni) take && unload ##1 take && unload);

endmodule

bind obm_lbist_compact obm_lbist_compact_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .MISR_W    (MISR_W)
) u_compact_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode         (cfg.cfg.mode),
    .take         (step.take),
    .unload       (step.unload),
    .mask_next    (step.mask_next),
    .checkpoint   (step.checkpoint),
    .mask_valid   (mask.valid),
    .misr_en_q    (misr_en_q),
    .active_mask_q(~unmasked_q),
    .misr_q       (misr_q),
    .sig_misr     (sig.misr)
);
