// Results unit checks

module obm_results_chk
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    localparam int unsigned ND = OBM_NUM_DOMAINS
) (
    input logic                                                           clk_i,
    input logic                                                           rst_ni,
    input logic                                                           evt_valid,
    input logic [   OBM_ARRAY_W-1:0]                                      evt_array,
    input logic                                                           evt_in_range,
    input logic [   OBM_ARRAY_W-1:0]                                      stage_array,
    input logic [  OBM_DOMAIN_W-1:0]                                      evt_domain,
    input logic [OBM_NUM_COUNTS-1:0]                                      count_inc,
    input logic                                                           evt_failed,
    input logic                                                           becomes_starved,
    input logic                                                           start_valid_q,
    input logic [   OBM_ARRAY_W-1:0]                                      start_array_q,
    input logic [            ND-1:0][OBM_NUM_COUNTS-1:0][OBM_COUNT_W-1:0] count,
    input logic [            ND-1:0][OBM_NUM_COUNTS-1:0]                  count_clear,
    input logic [            ND-1:0][               1:0]                  irq_status,
    input logic [            ND-1:0][               1:0]                  irq_clear
);

  // Events name existing arrays
  assert property (@(posedge clk_i) disable iff (!rst_ni) evt_valid |-> 32'(evt_array) < NUM_ARRAYS);

  // A start never meets a terminal event of its own array
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_valid_q && evt_in_range |-> start_array_q != stage_array);

  logic [ND-1:0] domain_hit;

  for (genvar d = 0; d < ND; d++) begin : g_domain
    assign domain_hit[d] = evt_in_range && (evt_domain == OBM_DOMAIN_W'(d));
  end

  for (genvar d = 0; d < ND; d++) begin : g_domain_check

    for (genvar c = 0; c < OBM_NUM_COUNTS; c++) begin : g_count
      // Counters only grow, saturate, and keep a same-cycle increment over a clear
      assert property (@(posedge clk_i) disable iff (!rst_ni) !count_clear[d][c] |=> count[d][c] >= $past(
          count[d][c]
      ));
      assert property (@(posedge clk_i) disable iff (!rst_ni) !count_clear[d][c] && domain_hit[d] && count_inc[c] && (count[d][c] != '1) |=>
                       count[d][c] == $past(
          count[d][c]
      ) + 1'b1);
      assert property (@(posedge clk_i) disable iff (!rst_ni) !count_clear[d][c] && (count[d][c] == '1) |=> count[d][c] == '1);
      assert property (@(posedge clk_i) disable iff (!rst_ni) count_clear[d][c] |=> count[d][c] == OBM_COUNT_W'($past(
          domain_hit[d] && count_inc[c]
      )));
      cover property (@(posedge clk_i) disable iff (!rst_ni) count_clear[d][c] && domain_hit[d] && count_inc[c]);
    end

    // A set meets a clear and wins
    assert property (@(posedge clk_i) disable iff (!rst_ni) domain_hit[d] && evt_failed |=> irq_status[d][IRQ_FAIL]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) domain_hit[d] && becomes_starved |=> irq_status[d][IRQ_STARVED]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_clear[d][IRQ_FAIL] && irq_status[d][IRQ_FAIL] |=> irq_status[d][IRQ_FAIL]);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !irq_clear[d][IRQ_STARVED] && irq_status[d][IRQ_STARVED] |=>
                     irq_status[d][IRQ_STARVED]);
    cover property (@(posedge clk_i) disable iff (!rst_ni) domain_hit[d] && evt_failed && irq_clear[d][IRQ_FAIL]);
  end

endmodule

bind obm_results obm_results_chk #(
    .NUM_ARRAYS(NUM_ARRAYS)
) u_results_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .evt_valid      (evt.valid),
    .evt_array      (evt.evt.array),
    .evt_in_range   (evt_in_range),
    .stage_array    (evt_array_q),
    .evt_domain     (evt_domain),
    .count_inc      (count_inc),
    .evt_failed     (evt_failed),
    .becomes_starved(becomes_starved),
    .start_valid_q  (start_valid_q),
    .start_array_q  (start_array_q),
    .count          (res.count),
    .count_clear    (res.count_clear),
    .irq_status     (res.irq_status),
    .irq_clear      (res.irq_clear)
);
