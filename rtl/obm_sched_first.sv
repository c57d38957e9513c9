// Scheduler lowest set bit

module obm_sched_first #(
    parameter int unsigned WIDTH   = 128,
    parameter int unsigned INDEX_W = (WIDTH > 1) ? $clog2(WIDTH) : 1
) (
    input  logic [  WIDTH-1:0] bits_i,
    output logic               found_o,
    output logic [INDEX_W-1:0] index_o
);

  localparam int unsigned LEVELS = (WIDTH > 1) ? $clog2(WIDTH) : 0;
  localparam int unsigned PADDED = 1 << LEVELS;

  logic [LEVELS:0][PADDED-1:0] level_found;
  logic [LEVELS:0][PADDED-1:0][INDEX_W-1:0] level_index;

  // Reduce pairs in a balanced tree so the depth grows with log2 WIDTH
  always_comb begin
    level_found = '0;
    level_index = '0;
    for (int unsigned i = 0; i < WIDTH; i++) begin
      level_found[0][i] = bits_i[i];
      level_index[0][i] = INDEX_W'(i);
    end
    for (int l = 0; l < int'(LEVELS); l++) begin
      for (int n = 0; n < int'(PADDED >> (l + 1)); n++) begin
        level_found[l+1][n] = level_found[l][2*n] | level_found[l][2*n+1];
        level_index[l+1][n] = level_found[l][2*n] ? level_index[l][2*n] : level_index[l][2*n+1];
      end
    end
  end

  assign found_o = level_found[LEVELS][0];
  assign index_o = level_index[LEVELS][0];

endmodule
