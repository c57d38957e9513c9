// Repair register file checks

module obm_repair_apb_chk
  import obm_repair_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [OBR_APB_ADDR_W-1:0] paddr_i,
    input logic [              31:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic [               2:0] pprot_i,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input logic                      irq_o,
    input logic [   OBR_NUM_IRQ-1:0] irq_status_q,
    input logic [   OBR_NUM_IRQ-1:0] irq_enable_q,
    input logic [               2:0] cmd_q,
    input logic                      tbl_req,
    input logic                      tbl_we,
    input logic                      tbl_gnt
);

  localparam int unsigned MAX_WAITS = 4;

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

  // Count the wait states of a transfer whose setup cycle came out of reset
  logic       setup_seen_q;
  logic [2:0] waits_q;
  logic       window_read;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
      waits_q      <= '0;
    end else if (psel_i && !penable_i) begin
      setup_seen_q <= 1'b1;
      waits_q      <= '0;
    end else if (pready_o) begin
      setup_seen_q <= 1'b0;
      waits_q      <= '0;
    end else if (psel_i && penable_i && (waits_q != '1)) begin
      waits_q <= waits_q + 1'b1;
    end
  end

  assign window_read = paddr_i[OBR_APB_ADDR_W-1] && !pwrite_i && !pslverr_o;

  // Bound the wait states
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && setup_seen_q &&
                   (32'(waits_q) == MAX_WAITS) |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && setup_seen_q && !window_read |-> waits_q == 3'd1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && setup_seen_q && window_read |-> waits_q >= 3'd2);

  // Interrupt follows status and enable
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  // One command strobe at a time, in the completing cycle of a write
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmd_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_q != '0 |-> pready_o && pwrite_i && !pslverr_o);

  // The window only reads, and holds a request until granted
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_req |-> !tbl_we);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_req && !tbl_gnt |=> tbl_req);

  // Exercise errors, window waits and back-to-back transfers
  cover property (@(posedge clk_i) pslverr_o && pwrite_i);
  cover property (@(posedge clk_i) pslverr_o && !pwrite_i);
  cover property (@(posedge clk_i) pready_o && window_read && waits_q == 3'd3);
  cover property (@(posedge clk_i) pready_o ##1 (psel_i && !penable_i));

endmodule

bind obm_repair_apb obm_repair_apb_chk u_apb_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .irq_o       (irq_o),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .cmd_q       (cmd_q),
    .tbl_req     (tbl.req),
    .tbl_we      (tbl.we),
    .tbl_gnt     (tbl.gnt)
);
