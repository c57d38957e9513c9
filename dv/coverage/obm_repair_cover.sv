// Repair block test plan cover points

// The bound modules import no package, because this file is compiled ahead of the RTL in
// every repair test build. Conditions that need package names are formed in the bind
// connections, which resolve in the scope of the unit.

module obm_repair_regs_cover (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        cmd_chain_load,
    input logic        cmd_program,
    input logic        cmd_clear,
    input logic [ 2:0] lstate,
    input logic        ready,
    input logic [31:0] err_loader,
    input logic [31:0] err_ana,
    input logic        err_cmd_multi,
    input logic        evt_done,
    input logic        evt_chain_load,
    input logic        evt_record,
    input logic        evt_verify_fail,
    input logic        evt_analysis,
    input logic        evt_unrepairable,
    input logic [ 4:0] slots_open
);

  logic [31:0] err;

  assign err = err_loader | err_ana | {19'd0, err_cmd_multi, 12'd0};

  // Commands
  c_cmd_chain_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_chain_load && lstate == 3'd1);

  c_cmd_program :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_program && lstate == 3'd1);

  c_cmd_clear_open_slots :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cmd_clear && slots_open != 5'd0);

  // Loader states
  c_state_boot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lstate == 3'd0);

  c_state_chain_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lstate == 3'd2);

  c_state_program :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lstate == 3'd3);

  c_ready :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ready);

  // Stream errors
  c_err_begin_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[0]);

  c_err_begin_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[1]);

  c_err_no_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[2]);

  c_err_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[3]);

  // Command errors
  c_err_cmd_busy :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[8]);

  c_err_cmd_slot_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[9]);

  c_err_cmd_locked :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[10]);

  c_err_cmd_denied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[11]);

  c_err_cmd_multi :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[12]);

  // Programming errors
  c_err_pgm_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[16]);

  c_err_pgm_not_blank :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[17]);

  c_err_pgm_denied :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[18]);

  // Chain errors
  c_err_chain_pass1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[24]);

  c_err_chain_pass2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err[25]);

  // Events
  c_evt_done :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_done);

  c_evt_chain_load :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_chain_load);

  c_evt_record :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_record);

  c_evt_verify_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_verify_fail);

  c_evt_analysis :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_analysis);

  c_evt_unrepairable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_unrepairable);

endmodule

bind obm_repair_apb obm_repair_regs_cover u_regs_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .cmd_chain_load  (ctl.cmd_chain_load),
    .cmd_program     (ctl.cmd_program),
    .cmd_clear       (ctl.cmd_clear),
    .lstate          (3'(ctl.lstate)),
    .ready           (ctl.ready),
    .err_loader      (32'(ctl.err_loader)),
    .err_ana         (32'(ctl.err_ana)),
    .err_cmd_multi   (cmd_multi_q),
    .evt_done        (ctl.evt_done),
    .evt_chain_load  (ctl.evt_chain_load),
    .evt_record      (ctl.evt_record),
    .evt_verify_fail (ctl.evt_verify_fail),
    .evt_analysis    (ctl.evt_analysis),
    .evt_unrepairable(ctl.evt_unrepairable),
    .slots_open      (ctl.slots_open)
);

module obm_repair_table_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       ana_write,
    input logic [2:0] ana_state,
    input logic       ldr_write,
    input logic [2:0] ldr_state,
    input logic       ana_meets_window,
    input logic       window_waited
);

  // Row states written by an analysis
  c_row_clean :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_write && ana_state == 3'd1);

  c_row_pending :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_write && ana_state == 3'd2);

  c_row_loaded_by_analysis :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_write && ana_state == 3'd3);

  c_row_unrepairable :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_write && ana_state == 3'd4);

  // Row states written by the loader
  c_row_loaded_by_loader :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ldr_write && ldr_state == 3'd3);

  c_row_pending_by_loader :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ldr_write && ldr_state == 3'd2);

  // Port meetings
  c_analyzer_meets_window :
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_meets_window);

  c_window_waited :
  cover property (@(posedge clk_i) disable iff (!rst_ni) window_waited);

endmodule

bind obm_repair_table obm_repair_table_cover u_table_cover (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ana_write       (ana.req && ana.gnt && ana.we),
    .ana_state       (3'(ana.wdata.state)),
    .ldr_write       (ldr.req && ldr.gnt && ldr.we),
    .ldr_state       (3'(ldr.wdata.state)),
    .ana_meets_window(ana.req && win.req),
    .window_waited   (win.req && win.gnt && win_waited_q)
);
