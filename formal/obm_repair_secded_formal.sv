// Fuse word SEC-DED proof harness

module obm_repair_secded_formal (
    input logic        clk_i,
    input logic [23:0] data_i,
    input logic [ 4:0] flip_a_i,
    input logic [ 4:0] flip_b_i
);

  logic [ 5:0] check;
  logic [29:0] word;
  logic [29:0] flip_a;
  logic [29:0] flip_b;

  logic [23:0] clean_data;
  logic        clean_corrected;
  logic        clean_uncorrectable;
  logic [23:0] single_data;
  logic        single_corrected;
  logic        single_uncorrectable;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [23:0] double_data;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        double_corrected;
  logic        double_uncorrectable;

  // Encode
  obm_repair_secded_enc u_enc (
      .data_i (data_i),
      .check_o(check)
  );

  assign word   = {check, data_i};
  assign flip_a = 30'(1) << flip_a_i;
  assign flip_b = 30'(1) << flip_b_i;

  // Decode the word clean, with one bit flipped and with two bits flipped
  obm_repair_secded_dec u_dec_clean (
      .word_i         (word),
      .data_o         (clean_data),
      .corrected_o    (clean_corrected),
      .uncorrectable_o(clean_uncorrectable)
  );

  obm_repair_secded_dec u_dec_single (
      .word_i         (word ^ flip_a),
      .data_o         (single_data),
      .corrected_o    (single_corrected),
      .uncorrectable_o(single_uncorrectable)
  );

  obm_repair_secded_dec u_dec_double (
      .word_i         (word ^ flip_a ^ flip_b),
      .data_o         (double_data),
      .corrected_o    (double_corrected),
      .uncorrectable_o(double_uncorrectable)
  );

  // Two distinct positions among the 30 protected bits
  a_flip_a_range :
  assume property (@(posedge clk_i) flip_a_i < 5'd30);

  a_flip_b_range :
  assume property (@(posedge clk_i) flip_b_i < 5'd30);

  a_flips_differ :
  assume property (@(posedge clk_i) flip_a_i != flip_b_i);

  // Decode results
  p_clean :
  assert property (@(posedge clk_i)
    (clean_data == data_i) && !clean_corrected && !clean_uncorrectable);

  p_single_corrected :
  assert property (@(posedge clk_i)
    (single_data == data_i) && single_corrected && !single_uncorrectable);

  p_double_detected :
  assert property (@(posedge clk_i) double_uncorrectable && !double_corrected);

endmodule
