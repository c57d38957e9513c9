// Repair mask reduction, group stage

module obm_repair_mask_group #(
    parameter  int unsigned GROUP_W = 16,
    localparam int unsigned POS_W   = $clog2(GROUP_W)
) (
    input  logic [GROUP_W-1:0]            bits_i,
    output logic [        4:0][POS_W-1:0] pos_o,
    output logic [        5:0]            count_o
);

  logic [GROUP_W-1:0][5:0] single;
  logic [GROUP_W-1:0][5:0] prefix;
  logic [GROUP_W-1:0][6:0] lower;

  // Count set bits up to each position
  always_comb begin
    for (int unsigned b = 0; b < GROUP_W; b++) begin
      single[b] = {5'b0, bits_i[b]};
    end
  end

  obm_repair_count_prefix #(
      .NUM(GROUP_W)
  ) u_prefix (
      .count_i (single),
      .prefix_o(prefix)
  );

  // Find the bit of each rank, lower[b][j] set when at least j bits lie below bit b
  always_comb begin
    pos_o = '0;
    for (int unsigned b = 0; b < GROUP_W; b++) begin
      lower[b] = (b == 0) ? 7'b1 : {prefix[b-1], 1'b1};
      for (int unsigned j = 0; j < 5; j++) begin
        if (bits_i[b] && lower[b][j] && !lower[b][j+1]) begin
          pos_o[j] = pos_o[j] | POS_W'(b);
        end
      end
    end
  end

  assign count_o = prefix[GROUP_W-1];

endmodule
