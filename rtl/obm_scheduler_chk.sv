// Run scheduler checker

module obm_scheduler_chk
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter obm_table_t DOMAIN = OBM_DEFAULT_DOMAIN,
    parameter int unsigned INDEX_W = 2
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input logic                                              issue_fire,
    input logic        [        INDEX_W-1:0]                 issue_array,
    input logic        [   OBM_DOMAIN_W-1:0]                 issue_domain,
    input logic        [     NUM_ARRAYS-1:0]                 inflight_q,
    input logic        [                7:0]                 count_q,
    input logic        [OBM_NUM_DOMAINS-1:0][           7:0] dom_count_q,
    input logic                                              cfg_enable,
    input logic        [      OBM_CAP_W-1:0]                 cfg_cap,
    input logic        [OBM_NUM_DOMAINS-1:0]                 cfg_dom_enable,
    input logic        [     NUM_ARRAYS-1:0]                 cfg_array_en,
    input logic                                              settling,
    input logic                                              evt_terminal,
    input logic        [     NUM_ARRAYS-1:0]                 evt_hit,
    input logic                                              cmd_valid_q,
    input obm_cmd_op_e                                       cmd_op,
    input logic        [    OBM_ARRAY_W-1:0]                 cmd_array,
    input logic        [OBM_NUM_DOMAINS-1:0][OBM_PASS_W-1:0] pass,
    input logic        [     OBM_PASS_W-1:0]                 pass_reference
);

  localparam int unsigned ND = OBM_NUM_DOMAINS;

  logic [             7:0]      counted;
  logic [          ND-1:0][7:0] dom_counted;
  logic [OBM_DOMAIN_W-1:0]      table_domain;
  logic                         array_enabled;

  always_comb begin
    counted = '0;
    for (int unsigned a = 0; a < NUM_ARRAYS; a++) begin
      counted = counted + 8'(inflight_q[a]);
    end
    dom_counted = '0;
    for (int unsigned a = 0; a < NUM_ARRAYS; a++) begin
      dom_counted[DOMAIN[a][OBM_DOMAIN_W-1:0]] += 8'(inflight_q[a]);
    end
    table_domain  = '0;
    array_enabled = 1'b0;
    for (int unsigned a = 0; a < NUM_ARRAYS; a++) begin
      if (issue_array == INDEX_W'(a)) begin
        table_domain  = DOMAIN[a][OBM_DOMAIN_W-1:0];
        array_enabled = cfg_array_en[a];
      end
    end
  end

  // A START never exceeds the cap
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_fire || count_q < 8'(cfg_cap))
  else $error("obm_scheduler: START at in-flight count %0d, cap %0d", count_q, cfg_cap);

  // No START to an array in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni) !issue_fire || !inflight_q[issue_array])
  else $error("obm_scheduler: START to array %0d already in flight", issue_array);

  // No START while disabled or settling
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_fire || (cfg_enable && cfg_dom_enable[table_domain] && array_enabled && !settling))
  else $error("obm_scheduler: START to array %0d while disabled or settling", issue_array);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !issue_fire || issue_domain == table_domain)
  else $error("obm_scheduler: START to array %0d charged to the wrong domain", issue_array);

  // One terminal event per in-flight period
  assert property (@(posedge clk_i) disable iff (!rst_ni) !evt_terminal || |(evt_hit & inflight_q))
  else $error("obm_scheduler: terminal event for an array not in flight");

  // Counters match the in-flight bits
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q == counted)
  else $error("obm_scheduler: in-flight count %0d, bits %0d", count_q, counted);

  assert property (@(posedge clk_i) disable iff (!rst_ni) dom_count_q == dom_counted)
  else $error("obm_scheduler: domain in-flight counts %0h, bits %0h", dom_count_q, dom_counted);

  // START and ABORT name an existing array
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmd_valid_q || cmd_op == CMD_CONFIG || 32'(cmd_array) < NUM_ARRAYS)
  else $error("obm_scheduler: command for array %0d out of range", cmd_array);

  // A START on the command link names an array in flight
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      !cmd_valid_q || cmd_op != CMD_START || inflight_q[cmd_array[INDEX_W-1:0]])
  else $error("obm_scheduler: START sent for an array not counted in flight");

  // Passes stay clamped and far from wrapping
  assert property (@(posedge clk_i) disable iff (!rst_ni) pass_reference[OBM_PASS_W-1:44] <= 4'h8)
  else $error("obm_scheduler: reference pass %0h past the offset point", pass_reference);

  for (genvar d = 0; d < ND; d++) begin : g_domain
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        pass[d] <= pass_reference + (OBM_PASS_W'(1) << 41))
    else $error("obm_scheduler: pass of domain %0d escaped the clamp", d);
  end

endmodule

bind obm_scheduler obm_scheduler_chk #(
    .NUM_ARRAYS(NUM_ARRAYS),
    .DOMAIN    (DOMAIN),
    .INDEX_W   (INDEX_W)
) u_scheduler_chk (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .issue_fire    (issue_fire),
    .issue_array   (issue_array),
    .issue_domain  (issue_domain),
    .inflight_q    (inflight_q),
    .count_q       (count_q),
    .dom_count_q   (dom_inflight),
    .cfg_enable    (cfg_enable),
    .cfg_cap       (cfg_cap),
    .cfg_dom_enable(cfg_dom_enable),
    .cfg_array_en  (cfg_array_en),
    .settling      (settling),
    .evt_terminal  (evt_terminal),
    .evt_hit       (evt_hit),
    .cmd_valid_q   (cmd_valid_q),
    .cmd_op        (cmd_q.op),
    .cmd_array     (cmd_q.array),
    .pass          (pass),
    .pass_reference(pass_reference)
);
