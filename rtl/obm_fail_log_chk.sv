// Fail log FIFO checks

module obm_fail_log_chk #(
    parameter  int unsigned DEPTH   = 16,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               push_i,
    input logic               pop_i,
    input logic               overflow_clear_i,
    input logic               empty_o,
    input logic               full,
    input logic [COUNT_W-1:0] count_q,
    input logic               overflow_q
);

  // Occupancy bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(empty_o && full));
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(count_q) <= DEPTH);

  // Count steps
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && !full && !pop_i |=> count_q == $past(
      count_q
  ) + 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && !empty_o && !push_i |=> count_q == $past(
      count_q
  ) - 1'b1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && pop_i && !empty_o |=> count_q == $past(
      count_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop_i && empty_o && !push_i |=> empty_o);

  // Overflow is sticky and set only by a dropped push
  assert property (@(posedge clk_i) disable iff (!rst_ni) overflow_q && !overflow_clear_i |=> overflow_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full && !pop_i |=> overflow_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !overflow_q && !(push_i && full && !pop_i) |=> !overflow_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_i && full && pop_i |=> full && (overflow_q == $past(
      overflow_q && !overflow_clear_i
  )));

  // Exercise full, overflow and pop with push
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && full && pop_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) push_i && full && !pop_i);

endmodule

bind obm_fail_log obm_fail_log_chk #(
    .DEPTH(DEPTH)
) u_fail_log_chk (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .push_i          (push_i),
    .pop_i           (pop_i),
    .overflow_clear_i(overflow_clear_i),
    .empty_o         (empty_o),
    .full            (full),
    .count_q         (count_q),
    .overflow_q      (overflow_q)
);
