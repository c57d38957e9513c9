// Fault-injecting RAM model

module obm_sram_1rw #(
    int unsigned DEPTH = 64,
    int unsigned WIDTH = 8,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input  logic             clk_i,
    input  logic             ce_i,
    input  logic             we_i,
    input  logic [   AW-1:0] addr_i,
    input  logic [WIDTH-1:0] wdata_i,
    output logic [WIDTH-1:0] rdata_o
);

  int index;
  bit hold_output;

  // Register with the testbench table
  initial begin
    index = obm_tb_pkg::ram_register($sformatf("%m"), DEPTH, WIDTH);
    hold_output = $test$plusargs("ram_hold");
  end

  // Invert the output on cycles that follow no read, so stale data is never trusted
  always_ff @(posedge clk_i) begin
    obm_tb_pkg::word_t data;
    if (ce_i && int'(addr_i) >= int'(DEPTH)) begin
      $display("TEST FAILED: RAM %0d access at %0d past depth %0d", index, addr_i, DEPTH);
      obm_tb_pkg::ram_errors++;
      obm_tb_pkg::stop_at_error();
    end else if (ce_i && we_i) begin
      obm_tb_pkg::rams[index].write(int'(addr_i), obm_tb_pkg::word_t'(wdata_i));
    end else if (ce_i) begin
      data = obm_tb_pkg::rams[index].read(int'(addr_i));
      rdata_o <= data[WIDTH-1:0];
    end
    if ((!ce_i || we_i) && !hold_output) rdata_o <= ~rdata_o;
  end

endmodule
