// Testbench RAM with one stuck-at cell

module obm_sram_1rw #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [WIDTH-1:0] rdata_q;

  // Fault controls, set by the testbench through hierarchical references
  bit fault_en = 1'b0;
  int unsigned fault_addr = 0;
  int unsigned fault_bit = 0;
  bit fault_value = 1'b0;

  function automatic logic [WIDTH-1:0] apply(int unsigned a, logic [WIDTH-1:0] w);
    logic [WIDTH-1:0] r;
    r = w;
    if (fault_en && a == fault_addr) r[fault_bit] = fault_value;
    return r;
  endfunction

  always_ff @(posedge clk_i) begin
    if (ce_i) begin
      if (we_i) begin
        mem[addr_i] <= apply(addr_i, wdata_i);
      end else begin
        rdata_q <= apply(addr_i, mem[addr_i]);
      end
    end
  end

  assign rdata_o = rdata_q;

endmodule
