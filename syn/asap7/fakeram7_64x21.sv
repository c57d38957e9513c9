// Simulation model of fakeram7_64x21

module fakeram7_64x21 (
    output logic [20:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [20:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  obm_fakeram7_model #(
      .WORDS(64),
      .BITS (21)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
