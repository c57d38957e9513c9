// Simulation model of a fakeram7 macro

module obm_fakeram7_model #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS = 8,
    localparam int unsigned AW = $clog2(WORDS)
) (
    output logic [BITS-1:0] rd_out,
    input  logic [  AW-1:0] addr_in,
    input  logic            we_in,
    input  logic [BITS-1:0] wd_in,
    input  logic            clk,
    input  logic            ce_in
);

  logic [BITS-1:0] mem[WORDS];

  // Read data is only defined in the cycle after a read, so every other cycle returns X
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
