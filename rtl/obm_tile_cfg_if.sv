// Tile configuration held by the network leaf

interface obm_tile_cfg_if;
  import obm_pkg::*;

  logic                        force_en;
  logic [OBM_FORCE_WAIT_W-1:0] force_wait;
  logic [OBM_STALL_W-1:0]      stall_limit;

  modport leaf(output force_en, output force_wait, output stall_limit);
  modport wrap(input force_en, input force_wait);
  modport seq(input stall_limit);
endinterface
