// Repair block top level

module obm_repair_top
  import obm_repair_pkg::*;
#(
    parameter  int unsigned     NUM_MEMS   = 8,
    parameter  obr_geom_table_t GEOM       = OBR_DEFAULT_GEOM,
    parameter  int unsigned     NUM_SLOTS  = 8,
    parameter  int unsigned     FUSE_WORDS = 256,
    parameter  int unsigned     CHAIN_DIV  = 4,
    localparam int unsigned     MAX_W      = obr_max_width(GEOM, NUM_MEMS),
    localparam int unsigned     FAW        = obr_log2(FUSE_WORDS)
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

  localparam int unsigned TAW = obr_table_aw(NUM_MEMS);
  localparam int unsigned CHAIN_LEN = obr_chain_len(GEOM, NUM_MEMS);

  // Unit connections
  obm_repair_tbl_if #(.AW(TAW)) ana_tbl ();
  obm_repair_tbl_if #(.AW(TAW)) win_tbl ();
  obm_repair_tbl_if #(.AW(TAW)) ldr_tbl ();
  obm_repair_fuse_if #(.AW(FAW)) fuse ();
  obm_repair_chain_if chain ();
  obm_repair_ctl_if ctl ();

  // Fail stream analysis
  obm_repair_analyzer #(
      .NUM_MEMS (NUM_MEMS),
      .GEOM     (GEOM),
      .NUM_SLOTS(NUM_SLOTS)
  ) u_analyzer (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .fs_valid_i(fs_valid_i),
      .fs_ready_o(fs_ready_o),
      .fs_kind_i (fs_kind_i),
      .fs_mem_i  (fs_mem_i),
      .fs_addr_i (fs_addr_i),
      .fs_mask_i (fs_mask_i),
      .tbl       (ana_tbl),
      .ctl       (ctl)
  );

  // Repair table
  obm_repair_table #(
      .NUM_MEMS(NUM_MEMS)
  ) u_table (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .ana   (ana_tbl),
      .win   (win_tbl),
      .ldr   (ldr_tbl)
  );

  // Fuse macro control
  obm_fuse_ctrl #(
      .FUSE_WORDS(FUSE_WORDS)
  ) u_fuse_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op           (fuse),
      .ctl          (ctl),
      .pgm_allow_i  (pgm_allow_i),
      .fuse_addr_o  (fuse_addr_o),
      .fuse_read_o  (fuse_read_o),
      .fuse_rdata_i (fuse_rdata_i),
      .fuse_pgm_o   (fuse_pgm_o),
      .fuse_bit_o   (fuse_bit_o),
      .fuse_supply_o(fuse_supply_o)
  );

  // Boot, chain load and programming
  obm_repair_loader #(
      .NUM_MEMS  (NUM_MEMS),
      .GEOM      (GEOM),
      .FUSE_WORDS(FUSE_WORDS)
  ) u_loader (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .pgm_allow_i   (pgm_allow_i),
      .tbl           (ldr_tbl),
      .fuse          (fuse),
      .chain         (chain),
      .ctl           (ctl),
      .repair_ready_o(repair_ready_o)
  );

  // Repair chain shifter
  obm_repair_chain #(
      .CHAIN_DIV(CHAIN_DIV)
  ) u_chain (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .op             (chain),
      .chain_so_o     (chain_so_o),
      .chain_si_i     (chain_si_i),
      .chain_shift_o  (chain_shift_o),
      .chain_capture_o(chain_capture_o),
      .chain_update_o (chain_update_o)
  );

  // Register file
  obm_repair_apb #(
      .NUM_MEMS  (NUM_MEMS),
      .NUM_SLOTS (NUM_SLOTS),
      .FUSE_WORDS(FUSE_WORDS),
      .CHAIN_DIV (CHAIN_DIV),
      .CHAIN_LEN (CHAIN_LEN)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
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
      .tbl      (win_tbl),
      .ctl      (ctl)
  );

endmodule
