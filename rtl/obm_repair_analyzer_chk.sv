// Repair analyzer checks

module obm_repair_analyzer_chk
  import obm_repair_pkg::*;
#(
    parameter  int unsigned NUM_SLOTS = 8,
    parameter  int unsigned MAX_W     = 32,
    parameter  int unsigned TAW       = 3,
    localparam int unsigned SLOT_W    = (NUM_SLOTS > 1) ? obr_log2(NUM_SLOTS) : 1,
    localparam int unsigned NUM_SUBS  = 6
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      fs_valid_i,
    input logic                      fs_ready_o,
    input logic     [           1:0] fs_kind_i,
    input logic     [ OBR_MEM_W-1:0] fs_mem_i,
    input logic     [OBR_ADDR_W-1:0] fs_addr_i,
    input logic     [     MAX_W-1:0] fs_mask_i,
    input logic                      hold,
    input logic                      ana_busy,
    input logic     [           4:0] slots_open,
    input obr_err_t                  err_ana,

    input logic               tbl_req,
    input logic               tbl_gnt,
    input logic               tbl_we,
    input logic     [TAW-1:0] tbl_addr,
    input obr_row_t           tbl_wdata,
    input logic               tbl_rvalid,

    input logic [NUM_SLOTS-1:0][          1:0] slot_state_q,
    input logic [NUM_SLOTS-1:0][OBR_MEM_W-1:0] slot_mem_q,

    input logic                                sk_valid_q,
    input logic                                lk_valid_q,
    input logic                                lk_wait,
    input logic                                lk_pass,
    input logic                                lk_begin,
    input logic                                sk_begin,
    input logic [ NUM_SLOTS-1:0]               closing_hit,
    input logic                                init_q,
    input logic [    SLOT_W-1:0]               init_slot_q,
    input logic                                s3_fail_fire,
    input logic                                s3_end_fire,
    input logic [    SLOT_W-1:0]               s3_slot_q,
    input logic [OBR_ADDR_W-1:0]               s3_row_q,
    input logic [           4:0][OBR_IO_W-1:0] s3_io_q,
    input logic [           2:0]               s3_io_count_q,
    input logic [  NUM_SUBS-1:0][        51:0] s3_sub_next,
    input logic                                write_done,
    input logic                                clear_done
);

  localparam logic [1:0] SLOT_FREE = 2'd0;
  localparam logic [1:0] SLOT_CLOSING = 2'd2;
  localparam int unsigned WAIT_BOUND = 8;

  typedef struct packed {
    logic [1:0]                 row_valid;
    logic [1:0][OBR_ADDR_W-1:0] row_addr;
    logic [1:0]                 io_valid;
    logic [1:0][OBR_IO_W-1:0]   io_addr;
    logic [2:0]                 pos;
    logic                       failed;
  } sub_t;

  logic [         4:0] used;
  logic [         4:0] waiting;
  logic [         4:0] claimed;
  logic                memory_unique;
  logic [NUM_SUBS-1:0] sub_covers;
  logic [NUM_SUBS-1:0] sub_in_order;
  logic                closing_read;
  logic [         3:0] wait_q;
  logic [         4:0] slots_before_q;
  logic                freed_q;

  // Count slots and look for two on one memory
  always_comb begin
    used = '0;
    memory_unique = 1'b1;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      used = used + 5'(slot_state_q[s] != SLOT_FREE);
      for (int unsigned t = s + 1; t < NUM_SLOTS; t++) begin
        if ((slot_state_q[s] != SLOT_FREE) && (slot_state_q[t] != SLOT_FREE) &&
            (slot_mem_q[s] == slot_mem_q[t])) begin
          memory_unique = 1'b0;
        end
      end
    end
  end

  // Add the BEGINs in lookup and skid that may open a slot, up to the slot count
  assign waiting = 5'(lk_valid_q && lk_begin && (lk_pass || lk_wait)) + 5'(sk_valid_q && sk_begin);
  assign claimed = (32'(used + waiting) > NUM_SLOTS) ? 5'(NUM_SLOTS) : used + waiting;

  // Look for a read of a memory whose END has not written its row
  always_comb begin
    closing_read = 1'b0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if ((slot_state_q[s] == SLOT_CLOSING) && (TAW'(slot_mem_q[s]) == tbl_addr)) begin
        closing_read = tbl_req && tbl_gnt && !tbl_we;
      end
    end
  end

  // Count the cycles a BEGIN has waited in lookup
  always_ff @(posedge clk_i) begin
    if (!rst_ni || !(lk_valid_q && lk_wait)) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 4'd1;
    end
  end

  // Keep the count and the frees of the cycle before
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slots_before_q <= '0;
      freed_q        <= 1'b0;
    end else begin
      slots_before_q <= slots_open;
      freed_q        <= write_done || clear_done;
    end
  end

  // Row or every reduced failing IO covered after the step
  always_comb begin
    for (int unsigned n = 0; n < NUM_SUBS; n++) begin
      sub_t sub;
      logic row_covered;
      logic ios_covered;
      sub = sub_t'(s3_sub_next[n]);
      row_covered = 1'b0;
      for (int unsigned i = 0; i < 2; i++) begin
        row_covered = row_covered || (sub.row_valid[i] && (sub.row_addr[i] == s3_row_q));
      end
      ios_covered = (s3_io_count_q <= 3'd5);
      for (int unsigned j = 0; j < 5; j++) begin
        if (32'(s3_io_count_q) > j) begin
          ios_covered = ios_covered && ((sub.io_valid[0] && (sub.io_addr[0] == s3_io_q[j])) ||
              (sub.io_valid[1] && (sub.io_addr[1] == s3_io_q[j])));
        end
      end
      sub_covers[n]   = sub.failed || row_covered || ios_covered;
      sub_in_order[n] = (sub.pos <= 3'd4);
    end
  end

  // Stream handshake
  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fs_valid_i && !fs_ready_o |=> fs_valid_i && $stable(
      {fs_kind_i, fs_mem_i, fs_addr_i, fs_mask_i}
  ));

  a_ready_low_in_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) hold |-> !fs_ready_o);

  a_ready_low_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !fs_ready_o);

  a_skid_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fs_valid_i && fs_ready_o |-> !sk_valid_q);

  a_busy_on_take :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fs_valid_i && fs_ready_o |-> ana_busy);

  // Slot state
  a_one_slot_per_memory :
  assert property (@(posedge clk_i) disable iff (!rst_ni) memory_unique);

  a_slots_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) slots_open == claimed);

  a_slots_cover_skid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sk_valid_q |-> slots_open != '0);

  a_slots_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slots_open) <= NUM_SLOTS);

  a_slots_after_wait :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_valid_q && lk_wait |=> slots_open != '0);

  // Count down only after a table write or a clear, so that a read then sees the result, or
  // when a BEGIN from the skid register is dropped in lookup
  a_slots_fall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slots_open < slots_before_q |-> freed_q || (lk_valid_q && lk_begin && !lk_pass && !lk_wait));

  a_busy_with_slots :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (used != '0) |-> ana_busy);

  a_busy_with_count :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (slots_open != '0) |-> ana_busy);

  a_wait_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lk_valid_q && lk_wait |-> wait_q < 4'(WAIT_BOUND));

  a_init_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    init_q && s3_fail_fire |-> init_slot_q != s3_slot_q);

  a_clear_frees :
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_done |=> used == '0);

  a_one_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(err_ana));

  // Table port
  a_request_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    tbl_req && !tbl_gnt |=> tbl_req && (tbl_we == $past(
      tbl_we
  )) && (tbl_addr == $past(
      tbl_addr
  )) && (!tbl_we || (tbl_wdata == $past(
      tbl_wdata
  ))));

  a_write_before_read :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !closing_read);

  a_read_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_q |-> tbl_rvalid);

  // Every live sub-analyzer covers the record it took
  a_step_covers :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_fail_fire |-> &sub_covers);

  a_position_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) s3_fail_fire |-> &sub_in_order);

  // Cases worth reaching
  c_end_after_fail :
  cover property (@(posedge clk_i) disable iff (!rst_ni) s3_fail_fire ##1 s3_end_fire);

  c_begin_waits_closing :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lk_valid_q && lk_wait && (|closing_hit));

  c_begin_waits_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) lk_valid_q && lk_wait && !(|closing_hit));

  c_begin_holds_count :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
    lk_valid_q && lk_wait && write_done && (used == 5'd1) ##1
    lk_valid_q && lk_begin && (used == '0) && (slots_open == 5'd1));

  c_port_taken :
  cover property (@(posedge clk_i) disable iff (!rst_ni) tbl_req && !tbl_gnt);

  c_clear_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) clear_done && (used != '0));

  c_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_done);

  c_err_range :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_ana.stream_range);

  c_err_begin_open :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_ana.stream_begin_open);

  c_err_begin_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_ana.stream_begin_full);

  c_err_no_slot :
  cover property (@(posedge clk_i) disable iff (!rst_ni) err_ana.stream_no_slot);

endmodule

bind obm_repair_analyzer obm_repair_analyzer_chk #(
    .NUM_SLOTS(NUM_SLOTS),
    .MAX_W    (MAX_W),
    .TAW      (TAW)
) u_analyzer_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .fs_valid_i   (fs_valid_i),
    .fs_ready_o   (fs_ready_o),
    .fs_kind_i    (fs_kind_i),
    .fs_mem_i     (fs_mem_i),
    .fs_addr_i    (fs_addr_i),
    .fs_mask_i    (fs_mask_i),
    .hold         (ctl.hold),
    .ana_busy     (ctl.ana_busy),
    .slots_open   (ctl.slots_open),
    .err_ana      (ctl.err_ana),
    .tbl_req      (tbl.req),
    .tbl_gnt      (tbl.gnt),
    .tbl_we       (tbl.we),
    .tbl_addr     (tbl.addr),
    .tbl_wdata    (tbl.wdata),
    .tbl_rvalid   (tbl.rvalid),
    .slot_state_q (slot_state_q),
    .slot_mem_q   (slot_mem_q),
    .sk_valid_q   (sk_valid_q),
    .lk_valid_q   (lk_valid_q),
    .lk_wait      (lk_wait),
    .lk_pass      (lk_pass),
    .lk_begin     (lk_q.kind == OBR_REC_BEGIN),
    .sk_begin     ((sk_q.kind == OBR_REC_BEGIN) && (32'(sk_q.mem) < NUM_MEMS)),
    .closing_hit  (closing_hit),
    .init_q       (init_q),
    .init_slot_q  (init_slot_q),
    .s3_fail_fire (s3_fail_fire),
    .s3_end_fire  (s3_end_fire),
    .s3_slot_q    (s3_slot_q),
    .s3_row_q     (s3_row_q),
    .s3_io_q      (s3_io_q),
    .s3_io_count_q(s3_io_count_q),
    .s3_sub_next  (s3_sub_next),
    .write_done   (write_done),
    .clear_done   (clear_done)
);
