// Fuse record SEC-DED decoder

module obm_repair_secded_dec
  import obm_repair_pkg::*;
(
    input  logic [OBR_DATA_W+OBR_CHECK_W-1:0] word_i,
    output logic [            OBR_DATA_W-1:0] data_o,
    output logic                              corrected_o,
    output logic                              uncorrectable_o
);

  localparam int unsigned HAMMING_W = OBR_CHECK_W - 1;
  localparam int unsigned LAST_POSITION = OBR_DATA_W + HAMMING_W;

  // Hamming position of a data bit, skipping the powers of two
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 2;
    for (int unsigned seen = 0; seen <= index; seen++) begin
      position++;
      if ((position & (position - 1)) == 0) begin
        position++;
      end
    end
    return position;
  endfunction

  logic [OBR_DATA_W-1:0] data;
  logic [ HAMMING_W-1:0] expected;
  logic [ HAMMING_W-1:0] syndrome;
  logic                  parity;
  logic                  in_range;

  assign data = word_i[OBR_DATA_W-1:0];

  // Recompute the Hamming checks and compare
  always_comb begin
    expected = '0;
    for (int unsigned index = 0; index < OBR_DATA_W; index++) begin
      for (int unsigned check = 0; check < HAMMING_W; check++) begin
        if (((data_position(index) >> check) & 1) != 0) begin
          expected[check] = expected[check] ^ data[index];
        end
      end
    end
  end

  assign syndrome = expected ^ word_i[OBR_DATA_W+:HAMMING_W];
  assign parity   = ^word_i;
  assign in_range = (32'(syndrome) <= LAST_POSITION);

  // Flip the data bit that the syndrome names
  always_comb begin
    for (int unsigned index = 0; index < OBR_DATA_W; index++) begin
      data_o[index] = data[index] ^ (parity && (32'(syndrome) == data_position(index)));
    end
  end

  // Classify
  assign corrected_o = parity && in_range;
  assign uncorrectable_o = parity ? !in_range : (syndrome != '0);

endmodule
