// Repair segment of one memory

module obm_repair_segment
  import obm_repair_pkg::*;
#(
    parameter int unsigned DEPTH      = 1024,
    parameter int unsigned WIDTH      = 32,
    parameter int unsigned ROW_MUX    = 4,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_IOS  = 2
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    input  logic                                 chain_si_i,
    output logic                                 chain_so_o,
    input  logic                                 shift_i,
    input  logic                                 capture_i,
    input  logic                                 update_i,
    output logic                                 loaded_o,
    output logic [           OBR_MAX_SPARES-1:0] row_en_o,
    output logic [OBR_MAX_SPARES*OBR_ADDR_W-1:0] row_addr_o,
    output logic [           OBR_MAX_SPARES-1:0] io_en_o,
    output logic [  OBR_MAX_SPARES*OBR_IO_W-1:0] io_addr_o
);

  localparam obr_geom_t GEOM = '{
      depth: DEPTH,
      width: WIDTH,
      row_mux: ROW_MUX,
      spare_rows: SPARE_ROWS,
      spare_ios: SPARE_IOS
  };
  localparam int unsigned RB = obr_row_bits(GEOM);
  localparam int unsigned IB = obr_io_bits(GEOM);
  localparam int unsigned LEN = obr_seg_len(GEOM);
  localparam int unsigned IO_BASE = 1 + SPARE_ROWS * (1 + RB);

  // Both stages share the layout of S, and bit 0 of the active stage is the loaded flag
  logic [LEN-1:0] shift_q;
  logic [LEN-1:0] active_q;
  logic [LEN-1:0] shift_next;

  // Shift down, new bit at the top
  if (LEN > 1) begin : g_long
    assign shift_next = {chain_si_i, shift_q[LEN-1:1]};
  end else begin : g_short
    assign shift_next = chain_si_i;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      shift_q  <= '0;
      active_q <= '0;
    end else if (update_i) begin
      active_q <= shift_q | LEN'(1);
    end else if (capture_i) begin
      shift_q <= active_q;
    end else if (shift_i) begin
      shift_q <= shift_next;
    end
  end

  assign chain_so_o = shift_q[0];
  assign loaded_o   = active_q[0];

  // Drive the spare rows
  for (genvar spare = 0; spare < OBR_MAX_SPARES; spare++) begin : g_row
    if (spare < SPARE_ROWS) begin : g_used
      localparam int unsigned BASE = 1 + spare * (1 + RB);
      assign row_en_o[spare] = active_q[BASE];
      assign row_addr_o[spare*OBR_ADDR_W+:OBR_ADDR_W] = OBR_ADDR_W'(active_q[BASE+1+:RB]);
    end else begin : g_unused
      assign row_en_o[spare] = 1'b0;
      assign row_addr_o[spare*OBR_ADDR_W+:OBR_ADDR_W] = '0;
    end
  end

  // Drive the spare IOs
  for (genvar spare = 0; spare < OBR_MAX_SPARES; spare++) begin : g_io
    if (spare < SPARE_IOS) begin : g_used
      localparam int unsigned BASE = IO_BASE + spare * (1 + IB);
      assign io_en_o[spare] = active_q[BASE];
      assign io_addr_o[spare*OBR_IO_W+:OBR_IO_W] = OBR_IO_W'(active_q[BASE+1+:IB]);
    end else begin : g_unused
      assign io_en_o[spare] = 1'b0;
      assign io_addr_o[spare*OBR_IO_W+:OBR_IO_W] = '0;
    end
  end

endmodule
