// Repair mask count prefix

module obm_repair_count_prefix #(
    parameter  int unsigned NUM    = 16,
    localparam int unsigned LEVELS = (NUM > 1) ? $clog2(NUM) : 1
) (
    input  logic [NUM-1:0][5:0] count_i,
    output logic [NUM-1:0][5:0] prefix_o
);

  // Counts are thermometer codes saturated at six, bit k set when the count exceeds k
  function automatic logic [5:0] sat_add(logic [5:0] left, logic [5:0] right);
    logic [5:0] sum;
    for (int unsigned k = 0; k < 6; k++) begin
      sum[k] = left[k] | right[k];
      for (int unsigned a = 1; a <= k; a++) begin
        sum[k] = sum[k] | (left[a-1] & right[k-a]);
      end
    end
    return sum;
  endfunction

  logic [LEVELS:0][NUM-1:0][5:0] level;

  assign level[0] = count_i;

  // Add in a log-depth prefix tree
  for (genvar l = 0; l < LEVELS; l++) begin : gen_level
    for (genvar i = 0; i < NUM; i++) begin : gen_item
      if (i >= (1 << l)) begin : gen_add
        assign level[l+1][i] = sat_add(level[l][i], level[l][i-(1<<l)]);
      end else begin : gen_pass
        assign level[l+1][i] = level[l][i];
      end
    end
  end

  assign prefix_o = level[LEVELS];

endmodule
