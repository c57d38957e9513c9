// Test network tree

module obm_net
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter int unsigned RADIX      = 4
) (
    input logic clk_i,
    input logic rst_ni,

    obm_cmd_if.dst root_cmd,
    obm_evt_if.src root_evt,

    obm_cmd_if.src leaf_cmd[NUM_ARRAYS],
    obm_evt_if.dst leaf_evt[NUM_ARRAYS]
);

  localparam int unsigned LEVELS = obm_tree_levels(NUM_ARRAYS, RADIX);

  // Nodes on a level, level 0 next to the leaves
  function automatic int unsigned level_nodes(int unsigned level);
    int unsigned count = NUM_ARRAYS;
    for (int unsigned l = 0; l <= level; l++) begin
      count = (count + RADIX - 1) / RADIX;
    end
    return count;
  endfunction

  // First upward link driven by the nodes of a level
  function automatic int unsigned out_base(int unsigned level);
    int unsigned base = NUM_ARRAYS;
    for (int unsigned l = 0; l < level; l++) begin
      base += level_nodes(l);
    end
    return base;
  endfunction

  // Upward links: leaves first, then every node output by level
  localparam int unsigned LINKS = out_base(LEVELS);
  localparam int unsigned NODES = LINKS - NUM_ARRAYS;
  localparam int unsigned ROOT_LINK = LINKS - 1;

  logic     [     LINKS-1:0] up_valid;
  logic     [     LINKS-1:0] up_ready;
  obm_evt_t [     LINKS-1:0] up_evt;

  // Command registers, one per node, indexed like the node outputs
  logic     [     NODES-1:0] down_valid;
  obm_cmd_t [     NODES-1:0] down_cmd;

  // Flat views of the ports, also used by the checker
  logic                      root_cmd_valid;
  obm_cmd_t                  root_cmd_data;
  logic     [NUM_ARRAYS-1:0] leaf_cmd_valid;
  obm_cmd_t [NUM_ARRAYS-1:0] leaf_cmd_data;

  assign root_cmd_valid = root_cmd.valid;
  assign root_cmd_data  = root_cmd.cmd;

  // Tie the leaves to the tree
  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_leaf
    localparam int unsigned PARENT = k / RADIX;

    assign up_valid[k]       = leaf_evt[k].valid;
    assign up_evt[k]         = leaf_evt[k].evt;
    assign leaf_evt[k].ready = up_ready[k];

    assign leaf_cmd_valid[k] = down_valid[PARENT];
    assign leaf_cmd_data[k]  = down_cmd[PARENT];
    assign leaf_cmd[k].valid = leaf_cmd_valid[k];
    assign leaf_cmd[k].cmd   = leaf_cmd_data[k];
  end

  // Tie the root to the controller
  assign root_evt.valid      = up_valid[ROOT_LINK];
  assign root_evt.evt        = up_evt[ROOT_LINK];
  assign up_ready[ROOT_LINK] = root_evt.ready;

  // Build the tree level by level
  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    localparam int unsigned COUNT = level_nodes(level);
    localparam int unsigned INPUTS = (level == 0) ? NUM_ARRAYS : level_nodes(level - 1);
    localparam int unsigned IN_BASE = (level == 0) ? 0 : out_base(level - 1);
    localparam int unsigned OUT_BASE = out_base(level);

    for (genvar node = 0; node < COUNT; node++) begin : g_node
      localparam int unsigned FIRST = node * RADIX;
      localparam int unsigned CHILDREN = (INPUTS - FIRST < RADIX) ? INPUTS - FIRST : RADIX;
      localparam int unsigned SELF = OUT_BASE - NUM_ARRAYS + node;
      localparam int unsigned PARENT = (level + 1 < LEVELS) ? out_base(
          level + 1
      ) - NUM_ARRAYS + node / RADIX : 0;

      logic     parent_cmd_valid;
      obm_cmd_t parent_cmd;

      if (level + 1 < LEVELS) begin : g_inner
        assign parent_cmd_valid = down_valid[PARENT];
        assign parent_cmd       = down_cmd[PARENT];
      end else begin : g_top
        assign parent_cmd_valid = root_cmd_valid;
        assign parent_cmd       = root_cmd_data;
      end

      obm_net_node #(
          .CHILDREN(CHILDREN)
      ) u_node (
          .clk_i         (clk_i),
          .rst_ni        (rst_ni),
          .cmd_valid_i   (parent_cmd_valid),
          .cmd_i         (parent_cmd),
          .cmd_valid_o   (down_valid[SELF]),
          .cmd_o         (down_cmd[SELF]),
          .child_valid_i (up_valid[IN_BASE+FIRST+:CHILDREN]),
          .child_evt_i   (up_evt[IN_BASE+FIRST+:CHILDREN]),
          .child_ready_o (up_ready[IN_BASE+FIRST+:CHILDREN]),
          .parent_valid_o(up_valid[OUT_BASE+node]),
          .parent_evt_o  (up_evt[OUT_BASE+node]),
          .parent_ready_i(up_ready[OUT_BASE+node])
      );
    end
  end

endmodule
