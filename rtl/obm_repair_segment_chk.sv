// Repair segment checks

module obm_repair_segment_chk #(
    parameter int unsigned LEN = 1
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           chain_si_i,
    input logic           chain_so_o,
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

  // Keep the previous cycle
  logic           past_valid_q;
  logic           updated_q;
  logic           captured_q;
  logic           shifted_q;
  logic           si_q;
  logic [LEN-1:0] shift_prev_q;
  logic [LEN-1:0] active_prev_q;

  always_ff @(posedge clk_i) begin
    past_valid_q  <= rst_ni;
    updated_q     <= update_i;
    captured_q    <= capture_i && !update_i;
    shifted_q     <= shift_i && !capture_i && !update_i;
    si_q          <= chain_si_i;
    shift_prev_q  <= shift_q;
    active_prev_q <= active_q;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && updated_q |->
                   active_q == (shift_prev_q | LEN'(1)));

  // Shift stage holds without a strobe and in an update
  assert property (@(posedge clk_i) rst_ni && !shift_i && !capture_i && !update_i |=> $stable(
      shift_q
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && updated_q |-> shift_q == shift_prev_q);

  // Capture takes the active stage, a shift moves down by one
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && captured_q |->
                   shift_q == active_prev_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && shifted_q |->
                   shift_q == ((shift_prev_q >> 1) | (LEN'(si_q) << (LEN - 1))));
  assert property (@(posedge clk_i) chain_so_o == shift_q[0]);

  // Exercise a capture of a loaded segment
  cover property (@(posedge clk_i) disable iff (!rst_ni) capture_i && loaded_o);

endmodule

bind obm_repair_segment obm_repair_segment_chk #(
    .LEN(LEN)
) u_segment_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .chain_si_i(chain_si_i),
    .chain_so_o(chain_so_o),
    .shift_i   (shift_i),
    .capture_i (capture_i),
    .update_i  (update_i),
    .loaded_o  (loaded_o),
    .shift_q   (shift_q),
    .active_q  (active_q)
);
