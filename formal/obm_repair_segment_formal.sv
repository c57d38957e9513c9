// Repair segment proof harness

module obm_repair_segment_formal
  import obm_repair_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned ROW_MUX = 1,
    parameter int unsigned SPARE_ROWS = 2,
    parameter int unsigned SPARE_IOS = 2
) (
    input logic clk_i,
    input logic rst_ni,
    input logic chain_si_i,
    input logic shift_i,
    input logic capture_i,
    input logic update_i
);

  localparam obr_geom_t Geom = '{
      depth: DEPTH,
      width: WIDTH,
      row_mux: ROW_MUX,
      spare_rows: SPARE_ROWS,
      spare_ios: SPARE_IOS
  };
  localparam int unsigned RB = obr_row_bits(Geom);
  localparam int unsigned IB = obr_io_bits(Geom);
  localparam int unsigned ActiveW = 1 + 2 * (1 + OBR_ADDR_W) + 2 * (1 + OBR_IO_W);

  // Active stage bits that the geometry allows to be 1, in the order of the active vector
  function automatic logic [ActiveW-1:0] active_mask();
    logic [1:0] row_en = '0;
    logic [2*OBR_ADDR_W-1:0] row_addr = '0;
    logic [1:0] io_en = '0;
    logic [2*OBR_IO_W-1:0] io_addr = '0;
    for (int i = 0; i < int'(SPARE_ROWS); i++) begin
      row_en[i] = 1'b1;
      row_addr[i*OBR_ADDR_W+:OBR_ADDR_W] = OBR_ADDR_W'((1 << RB) - 1);
    end
    for (int i = 0; i < int'(SPARE_IOS); i++) begin
      io_en[i] = 1'b1;
      io_addr[i*OBR_IO_W+:OBR_IO_W] = OBR_IO_W'((1 << IB) - 1);
    end
    return {1'b1, row_en, row_addr, io_en, io_addr};
  endfunction

  localparam logic [ActiveW-1:0] ActiveMask = active_mask();

  /* verilator lint_off UNUSEDSIGNAL */
  logic                      chain_so;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      loaded;
  logic [               1:0] row_en;
  logic [2*OBR_ADDR_W-1:0]   row_addr;
  logic [               1:0] io_en;
  logic [  2*OBR_IO_W-1:0]   io_addr;
  logic [     ActiveW-1:0]   active;

  // Both flags start low, so that nothing is compared before the first clock edge or checked
  // for absent spares before the first reset.
  /* verilator lint_off PROCASSINIT */
  logic                      started_q = 1'b0;
  logic                      reset_seen_q = 1'b0;
  /* verilator lint_on PROCASSINIT */
  logic                      rst_n_q;
  logic                      update_q;
  logic [     ActiveW-1:0]   active_q;

  // Device under proof
  obm_repair_segment #(
      .DEPTH     (DEPTH),
      .WIDTH     (WIDTH),
      .ROW_MUX   (ROW_MUX),
      .SPARE_ROWS(SPARE_ROWS),
      .SPARE_IOS (SPARE_IOS)
  ) u_segment (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .chain_si_i(chain_si_i),
      .chain_so_o(chain_so),
      .shift_i   (shift_i),
      .capture_i (capture_i),
      .update_i  (update_i),
      .loaded_o  (loaded),
      .row_en_o  (row_en),
      .row_addr_o(row_addr),
      .io_en_o   (io_en),
      .io_addr_o (io_addr)
  );

  assign active = {loaded, row_en, row_addr, io_en, io_addr};

  // Keep the previous cycle
  always_ff @(posedge clk_i) begin
    started_q    <= 1'b1;
    reset_seen_q <= reset_seen_q | ~rst_ni;
    rst_n_q      <= rst_ni;
    update_q     <= update_i;
    active_q     <= active;
  end

  // Active stage
  p_active_held :
  assert property (@(posedge clk_i) !started_q || !rst_n_q || update_q || (active == active_q));

  p_absent_zero :
  assert property (@(posedge clk_i) !reset_seen_q || ((active & ~ActiveMask) == '0));

  // Reachability
  c_loaded :
  cover property (@(posedge clk_i) reset_seen_q && loaded && (row_en[0] || io_en[0]));

endmodule
