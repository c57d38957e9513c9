// Central controller

module obm_ctrl
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter obm_table_t DOMAIN = OBM_DEFAULT_DOMAIN,
    parameter int unsigned RADIX = 4,
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter int unsigned FAIL_LOG_DEPTH = 16
) (
    input  logic                                clk_i,
    input  logic                                rst_ni,
    input  logic                                psel_i,
    input  logic                                penable_i,
    input  logic                                pwrite_i,
    input  logic          [ OBM_APB_ADDR_W-1:0] paddr_i,
    input  logic          [               31:0] pwdata_i,
    input  logic          [                3:0] pstrb_i,
    input  logic          [                2:0] pprot_i,
    output logic          [               31:0] prdata_o,
    output logic                                pready_o,
    output logic                                pslverr_o,
    output logic          [OBM_NUM_DOMAINS-1:0] irq_o,
           obm_cmd_if.src                       cmd,
           obm_evt_if.dst                       evt
);

  obm_sched_if #(.NUM_ARRAYS(NUM_ARRAYS)) sched_link ();
  obm_res_if #(.NUM_ARRAYS(NUM_ARRAYS)) res_link ();
  obm_cmd_if cmd_link ();
  obm_evt_if evt_link ();

  // Hold STARTs after a bist reset until every tile's first two events can have reached the root
  localparam int unsigned SETTLE_CYCLES = 2 * NUM_ARRAYS + 4 * obm_tree_levels(
      NUM_ARRAYS, RADIX
  ) + 16;

  // Take every event at the root
  assign evt.ready = 1'b1;
  assign evt_link.valid = evt.valid;
  assign evt_link.evt = evt.evt;
  assign evt_link.ready = 1'b1;

  // Send scheduler commands down the tree
  assign cmd.valid = cmd_link.valid;
  assign cmd.cmd = cmd_link.cmd;

  obm_scheduler #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .DOMAIN        (DOMAIN),
      .EXTENDED_EN   (EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .SETTLE_CYCLES (SETTLE_CYCLES)
  ) u_scheduler (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .cfg   (sched_link),
      .evt   (evt_link),
      .cmd   (cmd_link)
  );

  obm_results #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .DOMAIN        (DOMAIN),
      .FAIL_LOG_EN   (FAIL_LOG_EN),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
  ) u_results (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .evt   (evt_link),
      .cmd   (cmd_link),
      .res   (res_link)
  );

  obm_apb_regs #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .EXTENDED_EN   (EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .FAIL_LOG_EN   (FAIL_LOG_EN),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH),
      .RADIX         (RADIX)
  ) u_apb_regs (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .sched    (sched_link),
      .res      (res_link)
  );

endmodule
