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
    input logic          ack,
    input logic          chain_so_o,
    input logic          chain_shift_o,
    input logic          chain_capture_o,
    input logic          chain_update_o
);

  logic [31:0] since_q;

  // Count cycles since the last strobe of any kind
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= 32'(CHAIN_DIV);
    end else if (chain_shift_o || chain_capture_o || chain_update_o) begin
      since_q <= 32'd1;
    end else if (since_q < 32'(CHAIN_DIV)) begin
      since_q <= since_q + 32'd1;
    end
  end

  // Strobes
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {chain_shift_o, chain_capture_o, chain_update_o}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_shift_o || chain_capture_o || chain_update_o |-> since_q >= CHAIN_DIV);
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_shift_o |=> !chain_shift_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_capture_o |=> !chain_capture_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_update_o |=> !chain_update_o);

  // Data bit set two cycles ahead of the edge that ends its strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_shift_o |-> $stable(chain_so_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $changed(chain_so_o) |-> !chain_shift_o);

  // One acknowledge per strobe, one cycle long
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack |=> !ack);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      chain_shift_o || chain_capture_o || chain_update_o |=> ack);
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack |-> req);

  // Exercise back-to-back shifts and an update
  cover property (@(posedge clk_i) disable iff (!rst_ni) chain_shift_o && since_q == CHAIN_DIV);
  cover property (@(posedge clk_i) disable iff (!rst_ni) chain_update_o);
  cover property (@(posedge clk_i) disable iff (!rst_ni) req && op == OBR_CHAIN_SHIFT && ack);

endmodule

bind obm_repair_chain obm_repair_chain_chk #(
    .CHAIN_DIV(CHAIN_DIV)
) u_chain_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .req            (op.req),
    .op             (op.op),
    .ack            (op.ack),
    .chain_so_o     (chain_so_o),
    .chain_shift_o  (chain_shift_o),
    .chain_capture_o(chain_capture_o),
    .chain_update_o (chain_update_o)
);
