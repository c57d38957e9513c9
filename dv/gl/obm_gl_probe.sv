// Access counter bound to every fakeram7 macro

module obm_gl_probe #(
    parameter int unsigned WORDS = 64,
    parameter int unsigned BITS  = 8
) (
    input logic clk,
    input logic ce_in,
    input logic we_in
);

  int key;

  initial key = obm_gl_pkg::macro_register(WORDS, BITS);

  // Count at the same edge that the macro model samples
  always @(posedge clk) begin
    if (ce_in === 1'b1 && we_in === 1'b1) obm_gl_pkg::macro_writes[key]++;
    else if (ce_in === 1'b1 && we_in === 1'b0) obm_gl_pkg::macro_reads[key]++;
    else if (ce_in !== 1'b0) obm_gl_pkg::macro_unknown[key]++;
  end

endmodule

bind obm_fakeram7_model obm_gl_probe #(
    .WORDS(WORDS),
    .BITS (BITS)
) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
