// Tile checker: leaf commands and event slice

module obm_tile_chk
  import obm_pkg::*;
(
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic          [OBM_ARRAY_W-1:0] array_id,
    input logic                            start,
    input logic                            abort,
    input logic                            seq_evt_valid,
    input logic                            seq_evt_ready,
    input obm_evt_kind_e                   seq_evt_kind,
    input logic                            evt_valid,
    input logic                            evt_ready,
    input obm_evt_t                        evt
);

  obm_evt_kind_e kind_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      kind_q <= EVT_RESTORING;
    end else begin
      if (seq_evt_valid && seq_evt_ready) begin
        kind_q <= seq_evt_kind;
      end
    end
  end

  // Decoded commands are exclusive
  a_start_abort_exclusive :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(start && abort));

  // Event held at the tile port until taken
  a_evt_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    evt_valid && !evt_ready |=> evt_valid && $stable(
      evt
  ));

  a_evt_array :
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid |-> (evt.array == array_id));

  // Slice passes every event on, in order
  a_slice_forwards :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    seq_evt_valid && seq_evt_ready |=> evt_valid && (evt.kind == kind_q));

endmodule

bind obm_tile obm_tile_chk u_tile_chk (
    .clk_i(clk_i),
    .rst_ni(bist_rst_ni),
    .array_id(array_id_i),
    .start(leaf.start),
    .abort(leaf.abort),
    .seq_evt_valid(leaf.evt_valid),
    .seq_evt_ready(leaf.evt_ready),
    .seq_evt_kind(leaf.evt.kind),
    .evt_valid(evt.valid),
    .evt_ready(evt.ready),
    .evt(evt.evt)
);
