// Repair chain shifter checks

module obm_repair_chain_chk
  import obm_repair_pkg::*;
#(
    parameter int unsigned CHAIN_DIV = 4
) (
    input logic          clk_i,
    input logic          rst_ni,
    input logic          req,
    input obr_chain_op_e op,
    input logic          gnt,
    input logic          ack,
    input logic          chain_so_o,
    input logic          chain_shift_o,
    input logic          chain_capture_o,
    input logic          chain_update_o
);

  logic [31:0] since_q;
  logic        strobe;

  assign strobe = chain_shift_o || chain_capture_o || chain_update_o;

  // Count cycles since the last strobe of any kind
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= 32'(CHAIN_DIV);
    end else if (strobe) begin
      since_q <= 32'd1;
    end else if (since_q < 32'(CHAIN_DIV)) begin
      since_q <= since_q + 32'd1;
    end
  end

  // Strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {chain_shift_o, chain_capture_o, chain_update_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe |-> since_q >= CHAIN_DIV);

  // Shift at the full rate while the next shift is waiting
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_shift_o && req && op == OBR_CHAIN_SHIFT |-> ##CHAIN_DIV chain_shift_o);

  // Set the data bit two cycles ahead of the edge that ends its strobe. A strobe in every cycle
  // leaves one cycle, and the bit then changes only with its own strobe.
  if (CHAIN_DIV >= 2) begin : g_setup
    assert property (@(posedge clk_i) disable iff (!rst_ni) strobe |=> !strobe);
    assert property (@(posedge clk_i) disable iff (!rst_ni) chain_shift_o |-> $stable(chain_so_o));
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(
        chain_so_o
    ) |-> !chain_shift_o);
  end else begin : g_direct
    assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(chain_so_o) |-> chain_shift_o);
  end

  // One acknowledge per strobe, one cycle after it, and a grant only to a request
  assert property (@(posedge clk_i) disable iff (!rst_ni) strobe |=> ack);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack |-> $past(strobe));
  assert property (@(posedge clk_i) disable iff (!rst_ni) gnt |-> req);

  // Exercise back-to-back shifts, an update and a request taken as it is raised
  cover property (@(posedge clk_i) disable iff (!rst_ni) chain_shift_o && since_q == CHAIN_DIV);
  cover property (@(posedge clk_i) disable iff (!rst_ni) chain_update_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) req && op == OBR_CHAIN_SHIFT && gnt);

endmodule

bind obm_repair_chain obm_repair_chain_chk #(
    .CHAIN_DIV(CHAIN_DIV)
) u_chain_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req            (op.req),
    .op             (op.op),
    .gnt            (op.gnt),
    .ack            (op.ack),
    .chain_so_o     (chain_so_o),
    .chain_shift_o  (chain_shift_o),
    .chain_capture_o(chain_capture_o),
    .chain_update_o (chain_update_o)
);
