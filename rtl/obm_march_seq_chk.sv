// TRSMarch sequencer checker

module obm_march_seq_chk
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic              clk_i,
    input logic              rst_ni,
    input logic              req_valid,
    input logic              req_write,
    input logic     [AW-1:0] req_addr,
    input logic              req_down,
    input obm_tag_t          req_tag,
    input logic              grant,
    input logic              rd_valid,
    input logic              rd_fetch,
    input logic              mw_accept,
    input logic              wb_refused,
    input logic              leaving,
    input logic              in_reorg,
    input logic              in_run,
    input logic              final_read,
    input logic              leaf_start,
    input logic              evt_valid,
    input logic              evt_ready,
    input obm_evt_t          evt
);

  logic fetch_pending_q;
  logic fetch_returned_q;
  logic [AW-1:0] fetch_addr_q;
  logic in_flight_q;
  logic handoff;
  logic terminal;
  logic restoring;

  // Track the latest fetch and its read return
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_pending_q <= 1'b0;
      fetch_returned_q <= 1'b0;
      fetch_addr_q <= '0;
    end else if (grant && !req_write && req_tag.fetch) begin
      fetch_pending_q <= 1'b1;
      fetch_returned_q <= 1'b0;
      fetch_addr_q <= req_addr;
    end else if (grant && req_write) begin
      fetch_pending_q  <= 1'b0;
      fetch_returned_q <= 1'b0;
    end else if (fetch_pending_q && rd_valid && rd_fetch) begin
      fetch_returned_q <= 1'b1;
    end
  end

  // Track the in-flight period at the sequencer output
  assign handoff   = evt_valid && evt_ready;
  assign restoring = handoff && (evt.kind == EVT_RESTORING);
  assign terminal  = handoff && (evt.kind != EVT_RESTORING);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      in_flight_q <= 1'b0;
    end else if (terminal) begin
      in_flight_q <= 1'b0;
    end else if (restoring || leaf_start) begin
      in_flight_q <= 1'b1;
    end
  end

  // Operation held until granted
  a_req_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    req_valid && !grant && !leaving && !(in_reorg && mw_accept)
    |=> req_valid && $stable(
      req_write
  ) && $stable(
      req_addr
  ) && $stable(
      req_down
  ) && $stable(
      req_tag
  ));

  // Nothing issued past the last word
  a_addr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_valid |-> (32'(req_addr) < DEPTH));

  a_nothing_after_final :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    in_run && final_read && grant |=> !req_valid);

  // Write-back only after its fetch returned
  a_wb_after_fetch :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    grant && req_write |-> fetch_returned_q && (req_addr == fetch_addr_q));

  a_no_wb_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !wb_refused);

  // One terminal event per in-flight period
  a_terminal_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) terminal |-> in_flight_q);

  a_restoring_not_in_flight :
  assert property (@(posedge clk_i) disable iff (!rst_ni) restoring |-> !in_flight_q);

  a_no_start_in_run :
  assert property (@(posedge clk_i) disable iff (!rst_ni) leaf_start |-> !in_run);

  // Event held until taken
  a_evt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

endmodule

bind obm_march_seq obm_march_seq_chk #(
    .DEPTH(DEPTH)
) u_march_seq_chk (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .req_valid(test.req_valid),
    .req_write(test.req_write),
    .req_addr(test.req_addr),
    .req_down(test.req_down),
    .req_tag(test.req_tag),
    .grant(test.grant),
    .rd_valid(test.rd_valid),
    .rd_fetch(test.rd_tag.fetch),
    .mw_accept(map.mw_accept),
    .wb_refused(map.wb_refused),
    .leaving(state_d != state_q),
    .in_reorg(state_q == ST_REORG),
    .in_run(state_q == ST_RUN),
    .final_read(cur_op_q.final_read),
    .leaf_start(leaf.start),
    .evt_valid(leaf.evt_valid),
    .evt_ready(leaf.evt_ready),
    .evt(leaf.evt)
);
