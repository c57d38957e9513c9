// Scheduler eight-way minimum

module obm_sched_min #(
    parameter int unsigned KEY_W = 49
) (
    input logic clk_i,
    input logic rst_ni,

    input logic [7:0][KEY_W-1:0] key_i,

    output logic [KEY_W-1:0] min_key_o
);

  logic [      3:0][KEY_W-1:0] pair_key_q;
  logic [      1:0][KEY_W-1:0] quad_key_q;
  logic [KEY_W-1:0]            final_key_q;

  // Compare pairs, one tree level per stage
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pair_key_q  <= '1;
      quad_key_q  <= '1;
      final_key_q <= '1;
    end else begin
      for (int unsigned p = 0; p < 4; p++) begin
        pair_key_q[p] <= (key_i[2*p+1] < key_i[2*p]) ? key_i[2*p+1] : key_i[2*p];
      end
      for (int unsigned q = 0; q < 2; q++) begin
        quad_key_q[q] <= (pair_key_q[2*q+1] < pair_key_q[2*q]) ? pair_key_q[2*q+1] : pair_key_q[2*q];
      end
      final_key_q <= (quad_key_q[1] < quad_key_q[0]) ? quad_key_q[1] : quad_key_q[0];
    end
  end

  assign min_key_o = final_key_q;

endmodule
