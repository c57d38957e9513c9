// Fuse record SEC-DED encoder

module obm_repair_secded_enc
  import obm_repair_pkg::*;
(
    input  logic [ OBR_DATA_W-1:0] data_i,
    output logic [OBR_CHECK_W-1:0] check_o
);

  localparam int unsigned HAMMING_W = OBR_CHECK_W - 1;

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

  logic [HAMMING_W-1:0] hamming;

  // Compute the Hamming checks
  always_comb begin
    hamming = '0;
    for (int unsigned index = 0; index < OBR_DATA_W; index++) begin
      for (int unsigned check = 0; check < HAMMING_W; check++) begin
        if (((data_position(index) >> check) & 1) != 0) begin
          hamming[check] = hamming[check] ^ data_i[index];
        end
      end
    end
  end

  // Add the overall parity
  assign check_o = {^{data_i, hamming}, hamming};

endmodule
