// Synthesis top with a spread of array geometries

module obm_synth_top
  import obm_pkg::*;
#(
    parameter bit REDUCED = 1'b0,
    localparam int unsigned NUM_ARRAYS = REDUCED ? 4 : OBM_MAX_ARRAYS,
    localparam int unsigned MAX_W = REDUCED ? 64 : OBM_MAX_WIDTH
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

  // Geometry lists, crossed so that every depth meets several widths
  localparam int unsigned NumDepths = 16;
  localparam int unsigned NumWidths = 9;
  typedef int unsigned depth_list_t[NumDepths];
  typedef int unsigned width_list_t[NumWidths];
  localparam depth_list_t DepthList = '{
      64,
      100,
      128,
      200,
      256,
      512,
      1000,
      1024,
      2048,
      3000,
      4096,
      6000,
      8192,
      12000,
      16384,
      64
  };
  localparam width_list_t WidthList = '{8, 13, 16, 32, 39, 64, 72, 100, 144};

  // Reduced build: two flop arrays and two single-macro arrays
  localparam obm_table_t ReducedDepth = '{0: 64, 1: 100, 2: 128, 3: 256, default: 64};
  localparam obm_table_t ReducedWidth = '{0: 8, 1: 13, 2: 64, 3: 32, default: 8};
  localparam obm_table_t ReducedDomain = '{0: 0, 1: 1, 2: 2, 3: 3, default: 0};

  function automatic obm_table_t full_depth();
    obm_table_t table_out;
    for (int unsigned k = 0; k < OBM_MAX_ARRAYS; k++) begin
      table_out[k] = DepthList[k%NumDepths];
    end
    return table_out;
  endfunction

  function automatic obm_table_t full_width();
    obm_table_t table_out;
    for (int unsigned k = 0; k < OBM_MAX_ARRAYS; k++) begin
      table_out[k] = WidthList[(k+k/NumDepths)%NumWidths];
    end
    return table_out;
  endfunction

  function automatic obm_table_t full_domain();
    obm_table_t table_out;
    for (int unsigned k = 0; k < OBM_MAX_ARRAYS; k++) begin
      table_out[k] = k % OBM_NUM_DOMAINS;
    end
    return table_out;
  endfunction

  localparam obm_table_t Depth = REDUCED ? ReducedDepth : full_depth();
  localparam obm_table_t Width = REDUCED ? ReducedWidth : full_width();
  localparam obm_table_t Domain = REDUCED ? ReducedDomain : full_domain();

  obm_top #(
      .NUM_ARRAYS(NUM_ARRAYS),
      .DEPTH     (Depth),
      .WIDTH     (Width),
      .DOMAIN    (Domain)
  ) u_top (
      .clk_i         (clk_i),
      .bist_rst_ni   (bist_rst_ni),
      .mission_rst_ni(mission_rst_ni),
      .psel_i        (psel_i),
      .penable_i     (penable_i),
      .pwrite_i      (pwrite_i),
      .paddr_i       (paddr_i),
      .pwdata_i      (pwdata_i),
      .pstrb_i       (pstrb_i),
      .pprot_i       (pprot_i),
      .prdata_o      (prdata_o),
      .pready_o      (pready_o),
      .pslverr_o     (pslverr_o),
      .irq_o         (irq_o),
      .m_req_i       (m_req_i),
      .m_we_i        (m_we_i),
      .m_addr_i      (m_addr_i),
      .m_wdata_i     (m_wdata_i),
      .m_ready_o     (m_ready_o),
      .m_rdata_o     (m_rdata_o),
      .m_rvalid_o    (m_rvalid_o)
  );

endmodule
