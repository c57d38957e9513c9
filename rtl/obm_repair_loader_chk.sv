// Repair loader checks

module obm_repair_loader_chk
  import obm_repair_pkg::*;
#(
    parameter int unsigned TAW = 3,
    parameter int unsigned FAW = 8
) (
    input logic                        clk_i,
    input logic                        rst_ni,
    input logic                        tbl_req,
    input logic                        tbl_we,
    input logic              [TAW-1:0] tbl_addr,
    input obr_row_t                    tbl_wdata,
    input logic                        tbl_gnt,
    input logic                        fuse_req,
    input obr_fuse_op_e                fuse_op,
    input logic              [FAW-1:0] fuse_word,
    input obr_record_t                 fuse_record,
    input logic                        fuse_done,
    input logic              [  FAW:0] fuse_next,
    input logic                        chain_req,
    input obr_chain_op_e               chain_op,
    input logic                        chain_bit_in,
    input logic                        chain_gnt,
    input obr_loader_state_e           lstate,
    input logic                        hold,
    input logic                        ready,
    input logic                        repair_ready_o,
    input logic                        err_chain_pass1,
    input logic                        err_chain_pass2,
    input logic                        err_cmd_busy,
    input logic                        err_cmd_slot_open,
    input logic                        err_cmd_locked,
    input logic                        err_cmd_denied,
    input logic                        evt_done,
    input logic                        evt_verify_fail,
    input logic                        tb_load,
    input logic                        tb_free
);

  logic         boot_chain_err_q;
  logic         next_check_q;
  logic [FAW:0] next_expect_q;

  // Note a chain error of the boot
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      boot_chain_err_q <= 1'b0;
    end else if (lstate == OBR_LSTATE_BOOT && (err_chain_pass1 || err_chain_pass2)) begin
      boot_chain_err_q <= 1'b1;
    end
  end

  // Expect FUSE_NEXT to stay outside the boot, or to move past the word of a program step that ends
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      next_check_q <= 1'b0;
    end else begin
      next_check_q <= (lstate != OBR_LSTATE_BOOT);
    end
    if (fuse_done && fuse_op == OBR_FUSE_PROGRAM) begin
      next_expect_q <= (FAW + 1)'(fuse_word) + 1'b1;
    end else begin
      next_expect_q <= fuse_next;
    end
  end

  // One long operation at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lstate != OBR_LSTATE_IDLE |=> lstate == $past(
      lstate
  ) || lstate == OBR_LSTATE_IDLE);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      lstate == OBR_LSTATE_IDLE |=> lstate != OBR_LSTATE_BOOT);
  assert property (@(posedge clk_i) !rst_ni |=> lstate == OBR_LSTATE_BOOT && hold && !ready);

  // Hold and ready
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold == (lstate != OBR_LSTATE_IDLE));
  assert property (@(posedge clk_i) disable iff (!rst_ni) ready |=> ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) repair_ready_o == ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lstate == OBR_LSTATE_BOOT |-> !ready);

  // Requests held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_req && !tbl_gnt |=> tbl_req && $stable(
      {tbl_we, tbl_addr, tbl_wdata}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_req && !fuse_done |=> fuse_req && $stable(
      {fuse_op, fuse_word, fuse_record}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) chain_req && !chain_gnt |=> chain_req && $stable(
      {chain_op, chain_bit_in}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) tb_load |-> tb_free);

  // Program at FUSE_NEXT, which moves on at the end of every program step and nowhere else
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_req && fuse_op == OBR_FUSE_PROGRAM |-> fuse_next == (FAW + 1)'(fuse_word));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      next_check_q |-> fuse_next == next_expect_q);

  // Commands are refused only one way at a time
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {err_cmd_busy, err_cmd_slot_open, err_cmd_locked, err_cmd_denied}
  ));

  // Exercise boots, verify failures and each refusal
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_done && $past(
      lstate == OBR_LSTATE_BOOT
  ) && !boot_chain_err_q);
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_done && $past(
      lstate == OBR_LSTATE_BOOT
  ) && boot_chain_err_q);
  cover property (@(posedge clk_i) disable iff (!rst_ni) evt_verify_fail);
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_cmd_busy);
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_cmd_slot_open);
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_cmd_locked);
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_cmd_denied);

endmodule

bind obm_repair_loader obm_repair_loader_chk #(
    .TAW(TAW),
    .FAW(FAW)
) u_loader_chk (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .tbl_req          (tbl.req),
    .tbl_we           (tbl.we),
    .tbl_addr         (tbl.addr),
    .tbl_wdata        (tbl.wdata),
    .tbl_gnt          (tbl.gnt),
    .fuse_req         (fuse.req),
    .fuse_op          (fuse.op),
    .fuse_word        (fuse.word),
    .fuse_record      (fuse.record),
    .fuse_done        (fuse.done),
    .fuse_next        (fuse_next_q),
    .chain_req        (chain.req),
    .chain_op         (chain.op),
    .chain_bit_in     (chain.bit_in),
    .chain_gnt        (chain.gnt),
    .lstate           (ctl.lstate),
    .hold             (ctl.hold),
    .ready            (ctl.ready),
    .repair_ready_o   (repair_ready_o),
    .err_chain_pass1  (ctl.err_loader.chain_pass1),
    .err_chain_pass2  (ctl.err_loader.chain_pass2),
    .err_cmd_busy     (ctl.err_loader.cmd_busy),
    .err_cmd_slot_open(ctl.err_loader.cmd_slot_open),
    .err_cmd_locked   (ctl.err_loader.cmd_locked),
    .err_cmd_denied   (ctl.err_loader.cmd_denied),
    .evt_done         (ctl.evt_done),
    .evt_verify_fail  (ctl.evt_verify_fail),
    .tb_load          (tb_load),
    .tb_free          (tb_free)
);
