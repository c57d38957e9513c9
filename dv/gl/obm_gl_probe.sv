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

bind fakeram7_64x21 obm_gl_probe #(64, 21) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_64x25 obm_gl_probe #(64, 25) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_64x28 obm_gl_probe #(64, 28) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_128x64 obm_gl_probe #(128, 64) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_256x32 obm_gl_probe #(256, 32) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_256x34 obm_gl_probe #(256, 34) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
bind fakeram7_2048x39 obm_gl_probe #(2048, 39) u_gl_probe (
    .clk  (clk),
    .ce_in(ce_in),
    .we_in(we_in)
);
