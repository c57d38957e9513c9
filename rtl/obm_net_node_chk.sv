// Test network node checker

module obm_net_node_chk
  import obm_pkg::*;
#(
    parameter int unsigned CHILDREN = 4
) (
    input logic                    clk_i,
    input logic                    rst_ni,
    input logic     [CHILDREN-1:0] child_valid_i,
    input logic     [CHILDREN-1:0] ready_q,
    input logic     [CHILDREN-1:0] slot_valid_q,
    input logic                    out_valid_q,
    input logic                    parent_valid_o,
    input obm_evt_t                parent_evt_o,
    input logic                    parent_ready_i
);

  localparam int unsigned COUNT_W = $clog2(CHILDREN + 2) + 1;

  logic     [COUNT_W-1:0] held_q;
  logic     [COUNT_W-1:0] held_next;
  logic     [COUNT_W-1:0] stored;
  logic                   waiting_q;
  obm_evt_t               offered_q;

  // Count events in and out of the node
  always_comb begin
    held_next = held_q;
    stored    = COUNT_W'(out_valid_q);
    for (int unsigned c = 0; c < CHILDREN; c++) begin
      held_next = held_next + COUNT_W'(child_valid_i[c] && ready_q[c]);
      stored    = stored + COUNT_W'(slot_valid_q[c]);
    end
    held_next = held_next - COUNT_W'(parent_valid_o && parent_ready_i);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      held_q    <= '0;
      waiting_q <= 1'b0;
    end else begin
      held_q    <= held_next;
      waiting_q <= parent_valid_o && !parent_ready_i;
    end
  end

  always_ff @(posedge clk_i) begin
    offered_q <= parent_evt_o;
  end

  // Every event taken in is held or has left once
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q == stored)
  else $error("obm_net_node: event lost or duplicated (held %0d, stored %0d)", held_q, stored);

  // Held output event stays until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !waiting_q || (parent_valid_o && parent_evt_o == offered_q))
  else $error("obm_net_node: output event changed before it was taken");

endmodule

bind obm_net_node obm_net_node_chk #(
    .CHILDREN(CHILDREN)
) u_net_node_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .child_valid_i (child_valid_i),
    .ready_q       (ready_q),
    .slot_valid_q  (slot_valid_q),
    .out_valid_q   (out_valid_q),
    .parent_valid_o(parent_valid_o),
    .parent_evt_o  (parent_evt_o),
    .parent_ready_i(parent_ready_i)
);
