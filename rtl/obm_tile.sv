// Test tile of one array

module obm_tile
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit EXTENDED_EN = 1,
    parameter bit FORCED_SLOT_EN = 1,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic                            clk_i,
    input  logic                            bist_rst_ni,
    input  logic                            mission_rst_ni,
    input  logic          [OBM_ARRAY_W-1:0] array_id_i,
    input  logic                            m_req_i,
    input  logic                            m_we_i,
    input  logic          [         AW-1:0] m_addr_i,
    input  logic          [      WIDTH-1:0] m_wdata_i,
    output logic                            m_ready_o,
    output logic          [      WIDTH-1:0] m_rdata_o,
    output logic                            m_rvalid_o,
           obm_cmd_if.dst                   cmd,
           obm_evt_if.src                   evt
);

  obm_test_if #(
      .AW(AW),
      .W (WIDTH)
  ) test ();
  obm_map_if #(.AW(AW)) map ();
  obm_sig_if sig ();
  obm_leaf_if leaf ();
  obm_tile_cfg_if cfg ();

  logic ram_ce;
  logic ram_we;
  logic [AW-1:0] ram_addr;
  logic [WIDTH-1:0] ram_wdata;
  logic [WIDTH-1:0] ram_rdata;

  // Array wrapper and RAM
  obm_wrapper #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .FORCED_SLOT_EN(FORCED_SLOT_EN)
  ) u_wrapper (
      .clk_i(clk_i),
      .mission_rst_ni(mission_rst_ni),
      .m_req_i(m_req_i),
      .m_we_i(m_we_i),
      .m_addr_i(m_addr_i),
      .m_wdata_i(m_wdata_i),
      .m_ready_o(m_ready_o),
      .m_rdata_o(m_rdata_o),
      .m_rvalid_o(m_rvalid_o),
      .test(test.wrap),
      .map(map.wrap),
      .cfg(cfg.wrap),
      .ram_ce_o(ram_ce),
      .ram_we_o(ram_we),
      .ram_addr_o(ram_addr),
      .ram_wdata_o(ram_wdata),
      .ram_rdata_i(ram_rdata)
  );

  obm_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i(clk_i),
      .ce_i(ram_ce),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Test side
  obm_march_seq #(
      .DEPTH(DEPTH),
      .EXTENDED_EN(EXTENDED_EN)
  ) u_seq (
      .clk_i(clk_i),
      .rst_ni(bist_rst_ni),
      .test(test.seq),
      .map(map.seq),
      .sig(sig.seq),
      .leaf(leaf.seq),
      .cfg(cfg.seq)
  );

  obm_signature #(
      .WIDTH(WIDTH),
      .EXTENDED_EN(EXTENDED_EN)
  ) u_signature (
      .clk_i(clk_i),
      .rst_ni(bist_rst_ni),
      .test(test.mon),
      .sig(sig.sig)
  );

  obm_leaf #(
      .FORCED_SLOT_EN(FORCED_SLOT_EN)
  ) u_leaf (
      .clk_i(clk_i),
      .rst_ni(bist_rst_ni),
      .array_id_i(array_id_i),
      .cmd(cmd),
      .evt(evt),
      .leaf(leaf.leaf),
      .cfg(cfg.leaf)
  );

endmodule
