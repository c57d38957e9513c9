// Logic BIST block checks at the core side

module obm_lbist_top_chk
  import obm_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  busy,
    input obl_phase_e            phase,
    input logic                  cut_req_o,
    input logic                  test_mode_o,
    input logic                  cut_rst_no,
    input logic                  cut_clk_en_o,
    input logic                  scan_en_o,
    input logic [NUM_CHAINS-1:0] chain_si_o,
    input logic                  pd_ready_o,
    input logic                  pready_o,
    input logic                  done_o,
    input logic                  irq_o
);

  logic core_mission;
  logic core_free;

  assign core_mission = !test_mode_o && cut_rst_no && cut_clk_en_o && !scan_en_o
      && (chain_si_o == '0);
  assign core_free = (phase == OBL_PHASE_IDLE) || (phase == OBL_PHASE_CHECK)
      || (phase == OBL_PHASE_REQUEST) || (phase == OBL_PHASE_RELEASE);

  // Forced mission values and closed ports in every reset cycle, all mission values after it
  assert property (@(posedge clk_i)
      !rst_ni |-> !test_mode_o && cut_rst_no && cut_clk_en_o && !scan_en_o && !pd_ready_o
      && !pready_o);
  assert property (@(posedge clk_i)
      !rst_ni |=> core_mission && !cut_req_o && !pd_ready_o && !pready_o && !done_o && !irq_o);

  // Mission values outside a session and outside the sequencer's phases
  assert property (@(posedge clk_i) disable iff (!rst_ni) !busy |-> core_mission && !cut_req_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_free |-> core_mission);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET |-> chain_si_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET |-> !scan_en_o);

  // Stream closed before the request and outside a session
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (phase == OBL_PHASE_IDLE) || (phase == OBL_PHASE_CHECK) |-> !pd_ready_o);

  // Sessions with the core taken
  cover property (@(posedge clk_i) disable iff (!rst_ni) phase == OBL_PHASE_RESET && !cut_rst_no);
  cover property (@(posedge clk_i) disable iff (!rst_ni) busy && pd_ready_o);

endmodule

bind obm_lbist_top obm_lbist_top_chk #(
    .NUM_CHAINS(NUM_CHAINS)
) u_top_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .busy        (ctl.busy),
    .phase       (ctl.phase),
    .cut_req_o   (cut_req_o),
    .test_mode_o (test_mode_o),
    .cut_rst_no  (cut_rst_no),
    .cut_clk_en_o(cut_clk_en_o),
    .scan_en_o   (scan_en_o),
    .chain_si_o  (chain_si_o),
    .pd_ready_o  (pd_ready_o),
    .pready_o    (pready_o),
    .done_o      (done_o),
    .irq_o       (irq_o)
);
