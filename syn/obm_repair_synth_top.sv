// Repair block synthesis top with 128 memories of mixed geometry

module obm_repair_synth_top
  import obm_repair_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS  = 8,
    parameter  int unsigned FUSE_WORDS = 256,
    parameter  int unsigned CHAIN_DIV  = 4,
    localparam int unsigned NUM_MEMS   = OBR_MAX_MEMS,
    localparam int unsigned MAX_W      = OBR_MAX_WIDTH,
    localparam int unsigned FAW        = obr_log2(FUSE_WORDS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      fs_valid_i,
    output logic                      fs_ready_o,
    input  logic [               1:0] fs_kind_i,
    input  logic [     OBR_MEM_W-1:0] fs_mem_i,
    input  logic [    OBR_ADDR_W-1:0] fs_addr_i,
    input  logic [         MAX_W-1:0] fs_mask_i,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [OBR_APB_ADDR_W-1:0] paddr_i,
    input  logic [              31:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [              31:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o,
    output logic [           FAW-1:0] fuse_addr_o,
    output logic                      fuse_read_o,
    input  logic [    OBR_FUSE_W-1:0] fuse_rdata_i,
    output logic                      fuse_pgm_o,
    output logic [OBR_FUSE_BIT_W-1:0] fuse_bit_o,
    output logic                      fuse_supply_o,
    input  logic                      pgm_allow_i,
    output logic                      chain_so_o,
    input  logic                      chain_si_i,
    output logic                      chain_shift_o,
    output logic                      chain_capture_o,
    output logic                      chain_update_o,
    output logic                      repair_ready_o
);

  // Geometry lists, crossed so that every depth meets several widths and spare counts. Every
  // depth is a multiple of 8, so it suits every row_mux, and the widest memory is 144 bits.
  localparam int unsigned NumDepths = 16;
  localparam int unsigned NumWidths = 9;
  localparam int unsigned NumMuxes = 4;
  typedef int unsigned depth_list_t[NumDepths];
  typedef int unsigned width_list_t[NumWidths];
  typedef int unsigned mux_list_t[NumMuxes];
  localparam depth_list_t DepthList = '{
      64,
      96,
      128,
      200,
      256,
      512,
      640,
      1000,
      1024,
      2048,
      3000,
      4096,
      6000,
      8192,
      12000,
      16384
  };
  localparam width_list_t WidthList = '{8, 13, 16, 32, 39, 64, 72, 100, 144};
  localparam mux_list_t MuxList = '{1, 2, 4, 8};

  // Two spares of each kind on most memories, and every other pair of counts on the rest
  function automatic obr_geom_t geom_entry(int unsigned k);
    return '{
        depth: DepthList[k%NumDepths],
        width: WidthList[(k+k/NumDepths)%NumWidths],
        row_mux: MuxList[(k/2)%NumMuxes],
        spare_rows: (k % 4 == 3) ? (k / 4) % 3 : 2,
        spare_ios: (k % 4 == 3) ? (k / 12) % 3 : 2
    };
  endfunction

  // List the entries one call each, because Verilator folds a constant function that returns
  // one entry but not one that fills an array of structures
`define OBR_SYNTH_GEOM_8(first) \
  geom_entry(first), geom_entry(first + 1), geom_entry(first + 2), geom_entry(first + 3), \
  geom_entry(first + 4), geom_entry(first + 5), geom_entry(first + 6), geom_entry(first + 7)

  localparam obr_geom_table_t Geom = '{
      `OBR_SYNTH_GEOM_8(0),
      `OBR_SYNTH_GEOM_8(8),
      `OBR_SYNTH_GEOM_8(16),
      `OBR_SYNTH_GEOM_8(24),
      `OBR_SYNTH_GEOM_8(32),
      `OBR_SYNTH_GEOM_8(40),
      `OBR_SYNTH_GEOM_8(48),
      `OBR_SYNTH_GEOM_8(56),
      `OBR_SYNTH_GEOM_8(64),
      `OBR_SYNTH_GEOM_8(72),
      `OBR_SYNTH_GEOM_8(80),
      `OBR_SYNTH_GEOM_8(88),
      `OBR_SYNTH_GEOM_8(96),
      `OBR_SYNTH_GEOM_8(104),
      `OBR_SYNTH_GEOM_8(112),
      `OBR_SYNTH_GEOM_8(120)
  };
`undef OBR_SYNTH_GEOM_8

  obm_repair_top #(
      .NUM_MEMS  (NUM_MEMS),
      .GEOM      (Geom),
      .NUM_SLOTS (NUM_SLOTS),
      .FUSE_WORDS(FUSE_WORDS),
      .CHAIN_DIV (CHAIN_DIV)
  ) u_top (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .fs_valid_i     (fs_valid_i),
      .fs_ready_o     (fs_ready_o),
      .fs_kind_i      (fs_kind_i),
      .fs_mem_i       (fs_mem_i),
      .fs_addr_i      (fs_addr_i),
      .fs_mask_i      (fs_mask_i),
      .psel_i         (psel_i),
      .penable_i      (penable_i),
      .pwrite_i       (pwrite_i),
      .paddr_i        (paddr_i),
      .pwdata_i       (pwdata_i),
      .pstrb_i        (pstrb_i),
      .pprot_i        (pprot_i),
      .prdata_o       (prdata_o),
      .pready_o       (pready_o),
      .pslverr_o      (pslverr_o),
      .irq_o          (irq_o),
      .fuse_addr_o    (fuse_addr_o),
      .fuse_read_o    (fuse_read_o),
      .fuse_rdata_i   (fuse_rdata_i),
      .fuse_pgm_o     (fuse_pgm_o),
      .fuse_bit_o     (fuse_bit_o),
      .fuse_supply_o  (fuse_supply_o),
      .pgm_allow_i    (pgm_allow_i),
      .chain_so_o     (chain_so_o),
      .chain_si_i     (chain_si_i),
      .chain_shift_o  (chain_shift_o),
      .chain_capture_o(chain_capture_o),
      .chain_update_o (chain_update_o),
      .repair_ready_o (repair_ready_o)
  );

endmodule
