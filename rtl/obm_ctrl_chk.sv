// Controller checks of the in-flight periods

module obm_ctrl_chk
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic                            cmd_valid,
    input obm_cmd_op_e                     cmd_op,
    input logic          [OBM_ARRAY_W-1:0] cmd_array,
    input logic                            evt_valid,
    input logic                            evt_ready,
    input obm_evt_kind_e                   evt_kind,
    input logic          [OBM_ARRAY_W-1:0] evt_array,
    input logic                            settling
);

  logic [OBM_MAX_ARRAYS-1:0] inflight_q;
  logic                      start;
  logic                      accept;
  logic                      terminal;
  logic                      restoring;

  assign start = cmd_valid && (cmd_op == CMD_START);
  assign accept = evt_valid && evt_ready;
  assign terminal = accept && (evt_kind != EVT_RESTORING);
  assign restoring = accept && (evt_kind == EVT_RESTORING);

  // Track every array from START or RESTORING to its terminal event
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      inflight_q <= '0;
    end else begin
      if (terminal) begin
        inflight_q[evt_array] <= 1'b0;
      end
      if (restoring) begin
        inflight_q[evt_array] <= 1'b1;
      end
      if (start) begin
        inflight_q[cmd_array] <= 1'b1;
      end
    end
  end

  // Commands and events name existing arrays
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid && (cmd_op != CMD_CONFIG) |-> 32'(cmd_array) < NUM_ARRAYS);
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid |-> 32'(evt_array) < NUM_ARRAYS);

  // One START and one terminal event per in-flight period
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |-> !inflight_q[cmd_array]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) terminal |-> inflight_q[evt_array]);

  // RESTORINGs arrive inside the settle window
  assert property (@(posedge clk_i) disable iff (!rst_ni) restoring |-> settling);

  // A tile sends RESTORING only in its first cycle after bist reset and no START leaves until
  // the settle window ends, so a RESTORING never meets its array in flight or started.
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      restoring |-> !inflight_q[evt_array] && !(start && cmd_array == evt_array));

  // The root takes every event
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_ready);

  // Exercise the periods
  cover property (@(posedge clk_i) disable iff (!rst_ni) restoring);
  cover property (@(posedge clk_i) disable iff (!rst_ni) terminal && (evt_kind == EVT_PARKED));

endmodule

bind obm_ctrl obm_ctrl_chk #(
    .NUM_ARRAYS(NUM_ARRAYS)
) u_ctrl_chk (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .cmd_valid(cmd_link.valid),
    .cmd_op   (cmd_link.cmd.op),
    .cmd_array(cmd_link.cmd.array),
    .evt_valid(evt_link.valid),
    .evt_ready(evt_link.ready),
    .evt_kind (evt_link.evt.kind),
    .evt_array(evt_link.evt.array),
    .settling (sched_link.settling)
);
