// Repair table and its port arbiter

module obm_repair_table
  import obm_repair_pkg::*;
#(
    parameter  int unsigned NUM_MEMS = 8,
    localparam int unsigned TAW      = obr_table_aw(NUM_MEMS)
) (
    input logic                   clk_i,
    input logic                   rst_ni,
          obm_repair_tbl_if.store ana,
          obm_repair_tbl_if.store win,
          obm_repair_tbl_if.store ldr
);

  localparam int unsigned DEPTH = obr_table_depth(NUM_MEMS);

  logic               win_waited_q;
  logic               ana_gnt;
  logic               win_gnt;
  logic               ldr_gnt;
  logic               ram_ce;
  logic               ram_we;
  logic     [TAW-1:0] ram_addr;
  obr_row_t           ram_wdata;
  obr_row_t           ram_rdata;

  logic               ana_rvalid_q;
  logic               win_rvalid_q;
  logic               ldr_rvalid_q;

  // Grant in priority order
  assign win_gnt = win.req && (win_waited_q || !ana.req);
  assign ana_gnt = ana.req && !(win.req && win_waited_q);
  assign ldr_gnt = ldr.req && !ana.req && !win.req;

  assign ana.gnt = ana_gnt;
  assign win.gnt = win_gnt;
  assign ldr.gnt = ldr_gnt;

  // Remember a window read that lost this cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_waited_q <= 1'b0;
    end else begin
      win_waited_q <= win.req && !win_gnt;
    end
  end

  // Select the granted access
  always_comb begin
    ram_ce    = ana_gnt || win_gnt || ldr_gnt;
    ram_we    = ldr.we;
    ram_addr  = ldr.addr;
    ram_wdata = ldr.wdata;
    if (ana_gnt) begin
      ram_we    = ana.we;
      ram_addr  = ana.addr;
      ram_wdata = ana.wdata;
    end else if (win_gnt) begin
      ram_we    = win.we;
      ram_addr  = win.addr;
      ram_wdata = win.wdata;
    end
  end

  obm_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(OBR_ROW_W)
  ) u_ram (
      .clk_i  (clk_i),
      .ce_i   (ram_ce),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Flag read data one cycle after the grant
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ana_rvalid_q <= 1'b0;
      win_rvalid_q <= 1'b0;
      ldr_rvalid_q <= 1'b0;
    end else begin
      ana_rvalid_q <= ana_gnt && !ana.we;
      win_rvalid_q <= win_gnt && !win.we;
      ldr_rvalid_q <= ldr_gnt && !ldr.we;
    end
  end

  // Share the RAM output. It is a user's row only in that user's rvalid cycle, because the
  // next read by any user replaces it.
  assign ana.rvalid = ana_rvalid_q;
  assign win.rvalid = win_rvalid_q;
  assign ldr.rvalid = ldr_rvalid_q;
  assign ana.rdata  = ram_rdata;
  assign win.rdata  = ram_rdata;
  assign ldr.rdata  = ram_rdata;

endmodule
