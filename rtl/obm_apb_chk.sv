// APB4 slave protocol checks

module obm_apb_chk
  import obm_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [OBM_APB_ADDR_W-1:0] paddr_i,
    input logic [              31:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic [               2:0] pprot_i,
    input logic                      pready_o,
    input logic                      pslverr_o
);

  // Hold PREADY low in reset
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  // Requester sequencing
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && pready_o |=> !penable_i);

  // Requester holds the transfer until PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o |=> psel_i && penable_i &&
                   $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pprot_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o && pwrite_i |=> $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // Completer answers only in the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) pslverr_o |-> pready_o);

  // Exactly one wait state after a setup cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) (psel_i && !penable_i) ##1 (psel_i && penable_i) |->
                   !pready_o ##1 pready_o);

  // Exercise errors and back-to-back transfers
  cover property (@(posedge clk_i) pslverr_o && pwrite_i);
  cover property (@(posedge clk_i) pslverr_o && !pwrite_i);
  cover property (@(posedge clk_i) pready_o ##1 (psel_i && !penable_i));

endmodule

bind obm_apb_regs obm_apb_chk u_apb_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .psel_i   (psel_i),
    .penable_i(penable_i),
    .pwrite_i (pwrite_i),
    .paddr_i  (paddr_i),
    .pwdata_i (pwdata_i),
    .pstrb_i  (pstrb_i),
    .pprot_i  (pprot_i),
    .pready_o (pready_o),
    .pslverr_o(pslverr_o)
);
