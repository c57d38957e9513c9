// Simulation model of fakeram7_64x28

module fakeram7_64x28 (
    output logic [27:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [27:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  obm_fakeram7_model #(
      .WORDS(64),
      .BITS (28)
  ) u_model (
      .rd_out (rd_out),
      .addr_in(addr_in),
      .we_in  (we_in),
      .wd_in  (wd_in),
      .clk    (clk),
      .ce_in  (ce_in)
  );

endmodule
