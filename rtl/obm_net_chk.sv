// Test network checker

module obm_net_chk
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter int unsigned LEVELS     = 1,
    parameter int unsigned LINKS      = 5
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      root_cmd_valid,
    input obm_cmd_t                  root_cmd_data,
    input logic     [NUM_ARRAYS-1:0] leaf_cmd_valid,
    input obm_cmd_t [NUM_ARRAYS-1:0] leaf_cmd_data,
    input logic     [     LINKS-1:0] up_valid,
    input logic     [     LINKS-1:0] up_ready,
    input obm_evt_t [     LINKS-1:0] up_evt
);

  logic     [LEVELS-1:0] history_valid_q;
  obm_cmd_t [LEVELS-1:0] history_cmd_q;
  logic     [      31:0] in_count_q;
  logic     [      31:0] out_count_q;
  logic     [      31:0] in_now;
  logic     [ LINKS-1:0] waiting_q;
  obm_evt_t [ LINKS-1:0] offered_q;

  // Delay the root commands by the tree depth
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      history_valid_q <= '0;
    end else begin
      history_valid_q[0] <= root_cmd_valid;
      for (int unsigned l = 1; l < LEVELS; l++) begin
        history_valid_q[l] <= history_valid_q[l-1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    history_cmd_q[0] <= root_cmd_data;
    for (int unsigned l = 1; l < LEVELS; l++) begin
      history_cmd_q[l] <= history_cmd_q[l-1];
    end
  end

  // Every leaf sees every command exactly LEVELS cycles later
  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_leaf
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        leaf_cmd_valid[k] == history_valid_q[LEVELS-1])
    else $error("obm_net: command valid at leaf %0d out of step with the root", k);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !leaf_cmd_valid[k] || leaf_cmd_data[k] == history_cmd_q[LEVELS-1])
    else $error("obm_net: command at leaf %0d differs from the root", k);
  end

  // Every link holds an offered event until it is taken
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      waiting_q <= '0;
    end else begin
      waiting_q <= up_valid & ~up_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    offered_q <= up_evt;
  end

  for (genvar j = 0; j < LINKS; j++) begin : g_link
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !waiting_q[j] || (up_valid[j] && up_evt[j] == offered_q[j]))
    else $error("obm_net: event on link %0d changed before it was taken", j);
  end

  // Count events into the leaves and out of the root
  always_comb begin
    in_now = '0;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      in_now = in_now + 32'(up_valid[k] && up_ready[k]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_count_q  <= '0;
      out_count_q <= '0;
    end else begin
      in_count_q  <= in_count_q + in_now;
      out_count_q <= out_count_q + 32'(up_valid[LINKS-1] && up_ready[LINKS-1]);
    end
  end

  // The tree never emits more events than it took
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_count_q <= in_count_q)
  else $error("obm_net: more events left the root than entered the leaves");

endmodule

bind obm_net obm_net_chk #(
    .NUM_ARRAYS(NUM_ARRAYS),
    .LEVELS    (LEVELS),
    .LINKS     (LINKS)
) u_net_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .root_cmd_valid(root_cmd_valid),
    .root_cmd_data (root_cmd_data),
    .leaf_cmd_valid(leaf_cmd_valid),
    .leaf_cmd_data (leaf_cmd_data),
    .up_valid      (up_valid),
    .up_ready      (up_ready),
    .up_evt        (up_evt)
);
