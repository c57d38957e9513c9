// Repair mask reduction, merge stage

module obm_repair_mask_merge
  import obm_repair_pkg::*;
#(
    parameter  int unsigned NUM_GROUPS = 9,
    parameter  int unsigned GROUP_W    = 16,
    localparam int unsigned POS_W      = $clog2(GROUP_W)
) (
    input  logic [NUM_GROUPS-1:0][         4:0][POS_W-1:0] pos_i,
    input  logic [NUM_GROUPS-1:0][         5:0]            count_i,
    output logic [           4:0][OBR_IO_W-1:0]            io_o,
    output logic [           2:0]                          io_count_o
);

  logic [NUM_GROUPS-1:0][5:0] prefix;
  logic [NUM_GROUPS-1:0][6:0] earlier;
  logic [           5:0]      total;

  obm_repair_count_prefix #(
      .NUM(NUM_GROUPS)
  ) u_prefix (
      .count_i (count_i),
      .prefix_o(prefix)
  );

  // Place element k of group g at output j when the groups earlier hold j-k bits
  always_comb begin
    io_o = '0;
    for (int unsigned g = 0; g < NUM_GROUPS; g++) begin
      earlier[g] = (g == 0) ? 7'b1 : {prefix[g-1], 1'b1};
      for (int unsigned j = 0; j < 5; j++) begin
        for (int unsigned k = 0; k <= j; k++) begin
          if (count_i[g][k] && earlier[g][j-k] && !earlier[g][j-k+1]) begin
            io_o[j] = io_o[j] | OBR_IO_W'(g * GROUP_W) + OBR_IO_W'(pos_i[g][k]);
          end
        end
      end
    end
  end

  // Convert the saturated total to binary
  assign total = prefix[NUM_GROUPS-1];

  always_comb begin
    io_count_o = '0;
    for (int unsigned k = 0; k < 6; k++) begin
      if (total[k]) begin
        io_count_o = 3'(k + 1);
      end
    end
  end

endmodule
