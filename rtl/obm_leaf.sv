// Test network leaf of one tile

module obm_leaf
  import obm_pkg::*;
#(
    parameter bit FORCED_SLOT_EN = 1
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [OBM_ARRAY_W-1:0] array_id_i,
    obm_cmd_if.dst cmd,
    obm_evt_if.src evt,
    obm_leaf_if.leaf leaf,
    obm_tile_cfg_if.leaf cfg
);

  logic cmd_valid_q;
  logic cmd_mine_q;
  obm_cmd_op_e cmd_op_q;
  obm_mode_e cmd_mode_q;
  logic cmd_force_en_q;
  logic [OBM_FORCE_WAIT_W-1:0] cmd_force_wait_q;
  logic [OBM_STALL_W-1:0] cmd_stall_limit_q;
  logic mine;
  logic force_en_q;
  logic [OBM_FORCE_WAIT_W-1:0] force_wait_q;
  logic [OBM_STALL_W-1:0] stall_limit_q;
  logic slice_full_q;
  obm_evt_t slice_evt_q;

  // Command register, with the array compared on the way in
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_mine_q <= 1'b0;
      cmd_op_q <= CMD_START;
      cmd_mode_q <= MODE_BASE;
      cmd_force_en_q <= 1'b0;
      cmd_force_wait_q <= '0;
      cmd_stall_limit_q <= '0;
    end else begin
      cmd_valid_q <= cmd.valid;
      if (cmd.valid) begin
        cmd_mine_q <= (cmd.cmd.array == array_id_i);
        cmd_op_q <= cmd.cmd.op;
        cmd_mode_q <= cmd.cmd.mode;
        cmd_force_en_q <= cmd.cmd.force_en;
        cmd_force_wait_q <= cmd.cmd.force_wait;
        cmd_stall_limit_q <= cmd.cmd.stall_limit;
      end
    end
  end

  // Decode commands for this array
  assign mine = cmd_valid_q && cmd_mine_q;
  assign leaf.start = mine && (cmd_op_q == CMD_START);
  assign leaf.abort = mine && (cmd_op_q == CMD_ABORT);
  assign leaf.mode = cmd_mode_q;

  // Tile configuration
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      force_en_q <= FORCED_SLOT_EN;
      force_wait_q <= OBM_FORCE_WAIT_RESET;
      stall_limit_q <= OBM_STALL_LIMIT_RESET;
    end else if (cmd_valid_q && (cmd_op_q == CMD_CONFIG)) begin
      force_en_q <= FORCED_SLOT_EN && cmd_force_en_q;
      force_wait_q <= cmd_force_wait_q;
      stall_limit_q <= cmd_stall_limit_q;
    end
  end

  assign cfg.force_en = force_en_q;
  assign cfg.force_wait = force_wait_q;
  assign cfg.stall_limit = stall_limit_q;

  // Event slice, ready taken from the full flag
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slice_full_q <= 1'b0;
      slice_evt_q  <= '0;
    end else if (!slice_full_q) begin
      slice_full_q <= leaf.evt_valid;
      if (leaf.evt_valid) begin
        slice_evt_q <= leaf.evt;
      end
    end else if (evt.ready) begin
      slice_full_q <= 1'b0;
    end
  end

  // Stamp the array number on the way out, because it is a tie-off
  always_comb begin
    evt.evt = slice_evt_q;
    evt.evt.array = array_id_i;
  end

  assign leaf.evt_ready = !slice_full_q;
  assign evt.valid = slice_full_q;

endmodule
