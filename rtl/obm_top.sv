// Osier-MBIST top level

module obm_top
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter obm_table_t DEPTH = OBM_DEFAULT_DEPTH,
    parameter obm_table_t WIDTH = OBM_DEFAULT_WIDTH,
    parameter obm_table_t DOMAIN = OBM_DEFAULT_DOMAIN,
    parameter int unsigned RADIX = 4,
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter int unsigned FAIL_LOG_DEPTH = 16,
    localparam int unsigned MAX_W = obm_max_width(WIDTH, NUM_ARRAYS)
) (
    input  logic                             clk_i,
    input  logic                             bist_rst_ni,
    input  logic [           NUM_ARRAYS-1:0] mission_rst_ni,
    input  logic                             psel_i,
    input  logic                             penable_i,
    input  logic                             pwrite_i,
    input  logic [       OBM_APB_ADDR_W-1:0] paddr_i,
    input  logic [                     31:0] pwdata_i,
    input  logic [                      3:0] pstrb_i,
    input  logic [                      2:0] pprot_i,
    output logic [                     31:0] prdata_o,
    output logic                             pready_o,
    output logic                             pslverr_o,
    output logic [      OBM_NUM_DOMAINS-1:0] irq_o,
    input  logic [           NUM_ARRAYS-1:0] m_req_i,
    input  logic [           NUM_ARRAYS-1:0] m_we_i,
    input  logic [NUM_ARRAYS*OBM_ADDR_W-1:0] m_addr_i,
    input  logic [     NUM_ARRAYS*MAX_W-1:0] m_wdata_i,
    output logic [           NUM_ARRAYS-1:0] m_ready_o,
    output logic [     NUM_ARRAYS*MAX_W-1:0] m_rdata_o,
    output logic [           NUM_ARRAYS-1:0] m_rvalid_o
);

  obm_cmd_if root_cmd ();
  obm_evt_if root_evt ();
  obm_cmd_if leaf_cmd[NUM_ARRAYS] ();
  obm_evt_if leaf_evt[NUM_ARRAYS] ();

  obm_ctrl #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .DOMAIN        (DOMAIN),
      .RADIX         (RADIX),
      .EXTENDED_EN   (EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .FAIL_LOG_EN   (FAIL_LOG_EN),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
  ) u_ctrl (
      .clk_i    (clk_i),
      .rst_ni   (bist_rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cmd      (root_cmd),
      .evt      (root_evt)
  );

  obm_net #(
      .NUM_ARRAYS(NUM_ARRAYS),
      .RADIX     (RADIX)
  ) u_net (
      .clk_i   (clk_i),
      .rst_ni  (bist_rst_ni),
      .root_cmd(root_cmd),
      .root_evt(root_evt),
      .leaf_cmd(leaf_cmd),
      .leaf_evt(leaf_evt)
  );

  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_tile
    localparam int unsigned TILE_DEPTH = DEPTH[k];
    localparam int unsigned TILE_WIDTH = WIDTH[k];
    localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);

    logic [TILE_WIDTH-1:0] rdata;

    obm_tile #(
        .DEPTH         (TILE_DEPTH),
        .WIDTH         (TILE_WIDTH),
        .EXTENDED_EN   (EXTENDED_EN),
        .FORCED_SLOT_EN(FORCED_SLOT_EN)
    ) u_tile (
        .clk_i         (clk_i),
        .bist_rst_ni   (bist_rst_ni),
        .mission_rst_ni(mission_rst_ni[k]),
        .array_id_i    (OBM_ARRAY_W'(k)),
        .m_req_i       (m_req_i[k]),
        .m_we_i        (m_we_i[k]),
        .m_addr_i      (m_addr_i[k*OBM_ADDR_W+:TILE_AW]),
        .m_wdata_i     (m_wdata_i[k*MAX_W+:TILE_WIDTH]),
        .m_ready_o     (m_ready_o[k]),
        .m_rdata_o     (rdata),
        .m_rvalid_o    (m_rvalid_o[k]),
        .cmd           (leaf_cmd[k]),
        .evt           (leaf_evt[k])
    );

    // Zero the read data bits above the array width
    assign m_rdata_o[k*MAX_W+:MAX_W] = MAX_W'(rdata);
  end

endmodule
