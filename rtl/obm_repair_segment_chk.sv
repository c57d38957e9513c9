// Repair segment checks

module obm_repair_segment_chk #(
    parameter int unsigned LEN = 1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           shift_i,
    input logic           capture_i,
    input logic           update_i,
    input logic           loaded_o,
    input logic [LEN-1:0] shift_q,
    input logic [LEN-1:0] active_q
);

  // Active stage and loaded flag move only on update or reset
  assert property (@(posedge clk_i) rst_ni && !update_i |=> $stable(active_q));
  assert property (@(posedge clk_i) rst_ni && update_i |=> loaded_o);
  assert property (@(posedge clk_i) !rst_ni |=> active_q == '0 && shift_q == '0);

  // Shift stage holds without a strobe
  assert property (@(posedge clk_i) rst_ni && !shift_i && !capture_i && !update_i |=> $stable(
      shift_q
  ));

  // Exercise a capture of a loaded segment
  cover property (@(posedge clk_i) disable iff (!rst_ni) capture_i && loaded_o);

endmodule

bind obm_repair_segment obm_repair_segment_chk #(
    .LEN(LEN)
) u_segment_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .shift_i  (shift_i),
    .capture_i(capture_i),
    .update_i (update_i),
    .loaded_o (loaded_o),
    .shift_q  (shift_q),
    .active_q (active_q)
);
