// Repair loader

module obm_repair_loader
  import obm_repair_pkg::*;
#(
    parameter  int unsigned     NUM_MEMS   = 8,
    parameter  obr_geom_table_t GEOM       = OBR_DEFAULT_GEOM,
    parameter  int unsigned     FUSE_WORDS = 256,
    localparam int unsigned     TAW        = obr_table_aw(NUM_MEMS),
    localparam int unsigned     FAW        = obr_log2(FUSE_WORDS)
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      pgm_allow_i,
           obm_repair_tbl_if.user     tbl,
           obm_repair_fuse_if.loader  fuse,
           obm_repair_chain_if.loader chain,
           obm_repair_ctl_if.loader   ctl,
    output logic                      repair_ready_o
);

  localparam int unsigned CHAIN_LEN = obr_chain_len(GEOM, NUM_MEMS);
  localparam int unsigned PASS_LEN = CHAIN_LEN + OBR_MARKER_W;
  localparam int unsigned CNT_W = obr_log2(PASS_LEN + 1);
  localparam int unsigned INFO_ROWS = 1 << TAW;
  localparam int unsigned NUM_SPARES = OBR_NUM_SPARES;
  localparam logic [TAW-1:0] LAST_MEM = TAW'(NUM_MEMS - 1);
  localparam logic [FAW-1:0] LAST_WORD = FAW'(FUSE_WORDS - 1);
  localparam logic [FAW:0] ALL_WORDS = (FAW + 1)'(FUSE_WORDS);
  localparam logic [CNT_W-1:0] DATA_BITS = CNT_W'(CHAIN_LEN);
  localparam logic [CNT_W-1:0] PASS_BITS = CNT_W'(PASS_LEN);
  localparam logic [CNT_W-1:0] MARKER_BITS = CNT_W'(OBR_MARKER_W);
  localparam logic [CNT_W-1:0] LAST_OUT = CNT_W'(PASS_LEN - 1);

  // Shifts in flight between issue and acknowledge, three at CHAIN_DIV 1
  localparam int unsigned FLIGHT = 4;

  // Per-memory spares and the limits of a fuse record
  typedef struct packed {
    logic [NUM_SPARES-1:0] present;
    logic [OBR_ADDR_W:0]   rows;
    logic [OBR_IO_W-1:0]   width;
  } mem_info_t;

  typedef mem_info_t [INFO_ROWS-1:0] info_table_t;

  function automatic info_table_t build_info(obr_geom_table_t geom);
    info_table_t table_out = '0;
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      table_out[mem].present = obr_spares_present(geom[mem]);
      table_out[mem].rows = (OBR_ADDR_W + 1)'(obr_rows(geom[mem]));
      table_out[mem].width = OBR_IO_W'(geom[mem].width);
    end
    return table_out;
  endfunction

  localparam info_table_t MEM_INFO = build_info(GEOM);

  function automatic obr_row_t spares_row(obr_state_e state, obr_spares_t spares);
    obr_row_t row;
    row.state = state;
    {row.io, row.row} = spares;
    return row;
  endfunction

  typedef enum logic [3:0] {
    STEP_START,
    STEP_CAPTURE,
    STEP_PASS1,
    STEP_CLEAR,
    STEP_FUSE,
    STEP_PASS2,
    STEP_UPDATE,
    STEP_WALK,
    STEP_PGM_READ,
    STEP_PGM_WAIT,
    STEP_PGM_PICK,
    STEP_PGM_FUSE,
    STEP_PGM_WRITE,
    STEP_IDLE
  } step_e;

  typedef enum logic [1:0] {
    WALK_BOOT_LOADED,
    WALK_BOOT_KEPT,
    WALK_CHAIN_LOAD
  } walk_mode_e;

  typedef enum logic [2:0] {
    MERGE_IDLE,
    MERGE_CHECK,
    MERGE_READ,
    MERGE_WAIT,
    MERGE_WRITE
  } merge_e;

  typedef enum logic [1:0] {
    TABLE_READ,
    TABLE_WAIT,
    TABLE_WRITE
  } table_step_e;

  // Operation state
  obr_loader_state_e                    op_q;
  step_e                                step_q;
  logic                                 hold_q;
  logic                                 ready_q;
  logic              [           FAW:0] fuse_next_q;
  logic                                 pass1_ok_q;
  walk_mode_e                           walk_mode_q;
  obr_err_t                             err_q;
  logic                                 evt_done_q;
  logic                                 evt_chain_load_q;
  logic                                 evt_record_q;
  logic                                 evt_verify_fail_q;

  // Port request registers
  logic                                 tb_req_q;
  logic                                 tb_we_q;
  logic              [         TAW-1:0] tb_addr_q;
  obr_row_t                             tb_wdata_q;
  logic                                 tb_load;
  logic                                 tb_load_we;
  logic              [         TAW-1:0] tb_load_addr;
  obr_row_t                             tb_load_wdata;
  logic                                 tb_free;

  logic                                 ch_req_q;
  obr_chain_op_e                        ch_op_q;
  logic                                 ch_bit_q;

  logic                                 fu_req_q;
  obr_fuse_op_e                         fu_op_q;
  logic              [         FAW-1:0] fu_word_q;
  obr_record_t                          fu_record_q;

  // Chain passes
  logic              [       CNT_W-1:0] ps_idx_q;
  logic              [       CNT_W-1:0] ps_out_q;
  logic              [OBR_MARKER_W-2:0] ps_tail_q;
  logic                                 ps_err_q;
  logic                                 ps_pass2;
  logic                                 ps_active;
  logic                                 ps_more;
  logic                                 ps_walk;
  logic                                 ps_gate;
  logic                                 ps_issue;
  logic                                 ps_bit;
  logic                                 ps_end;
  logic                                 ps_ok;
  logic              [OBR_MARKER_W-1:0] ps_tail_d;
  logic                                 ps_err_d;
  logic                                 ps_room;
  logic                                 ps_data_out;

  // Chain image
  logic                                 img_restart;
  logic                                 img_advance;
  logic                                 img_fetch_en;
  logic                                 img_seg_last;
  logic                                 img_step_ready;
  logic                                 img_end_busy;
  obr_spares_t                          rd_spares;
  logic                                 img_bit_ready;
  logic                                 img_bit;
  logic                                 img_fetch_req;
  logic              [         TAW-1:0] img_fetch_addr;
  logic                                 img_fetch_take;
  logic                                 img_capture;
  logic                                 img_push;
  logic              [         TAW-1:0] img_row_addr;
  obr_row_t                             img_row;

  // Row clear after a failed first pass
  logic              [         TAW-1:0] cl_mem_q;

  // Fuse read and merge
  logic                                 fz_more_q;
  logic                                 buf_valid_q;
  obr_record_t                          buf_rec_q;
  merge_e                               mg_state_q;
  obr_record_t                          mg_rec_q;
  logic                                 mg_valid;
  logic              [             1:0] mg_spare;
  mem_info_t                            mg_info;
  obr_row_t                             mg_row;
  logic                                 fz_done;
  logic                                 fz_record;
  logic                                 mg_finish;
  logic                                 mg_take_buf;
  logic                                 buf_valid_d;
  logic                                 fz_more_d;

  // Final walk
  table_step_e                          wl_phase_q;
  logic              [         TAW-1:0] wl_mem_q;
  obr_row_t                             wl_row;

  // Programming walk
  logic              [         TAW-1:0] pg_mem_q;
  obr_row_t                             pg_row_q;
  logic              [  NUM_SPARES-1:0] pg_todo_q;
  logic              [             1:0] pg_sel_q;
  logic              [  NUM_SPARES-1:0] pg_cand;
  logic              [             1:0] pg_pick;
  obr_spares_t                          pg_row_spares;
  logic              [  NUM_SPARES-1:0] pg_present;
  obr_spares_t                          pg_spares;

  // Commands
  logic                                 cmd_any;
  logic                                 cmd_busy;
  logic                                 cmd_slot_open;
  logic                                 cmd_locked;
  logic                                 cmd_denied;
  logic                                 cmd_accept;

  // Judge commands in their strobe cycle
  assign cmd_any = ctl.cmd_chain_load || ctl.cmd_program;
  assign cmd_busy = cmd_any && (op_q != OBR_LSTATE_IDLE);
  assign cmd_slot_open = cmd_any && !cmd_busy && ctl.ana_busy;
  assign cmd_locked = ctl.cmd_program && !cmd_busy && !ctl.ana_busy && !ctl.unlocked;
  assign cmd_denied = ctl.cmd_program && !cmd_busy && !ctl.ana_busy && ctl.unlocked && !pgm_allow_i;
  assign cmd_accept = cmd_any && !cmd_busy && !cmd_slot_open && !cmd_locked && !cmd_denied;

  // Issue the shifts of a pass
  assign ps_active = (step_q == STEP_PASS1) || (step_q == STEP_PASS2);
  assign ps_pass2 = (step_q == STEP_PASS2);
  assign ps_more = (ps_idx_q != PASS_BITS);
  assign ps_walk = ps_pass2 ? (ps_idx_q >= MARKER_BITS) : (ps_idx_q < DATA_BITS);
  assign ps_room = (ps_idx_q - ps_out_q) < CNT_W'(FLIGHT);

  // Hold a walked bit until the walker can step and, in the second pass, its row is read. The last
  // bit of a segment in a boot's first pass writes its row at the acknowledge, so it also waits
  // for a free port and for the row of the segment before.
  always_comb begin
    ps_gate = !ps_walk || img_step_ready;
    if (ps_pass2) begin
      ps_gate = ps_gate && (!ps_walk || img_bit_ready);
    end else if (op_q == OBR_LSTATE_BOOT && ps_walk && img_seg_last) begin
      ps_gate = ps_gate && !(tb_req_q && !tbl.gnt) && !img_end_busy;
    end
  end

  assign ps_issue = ps_active && ps_more && (!ch_req_q || chain.gnt) && ps_room && ps_gate;

  always_comb begin
    if (ps_idx_q < MARKER_BITS) begin
      ps_bit = OBR_MARKER[ps_idx_q[2:0]];
    end else begin
      ps_bit = ps_pass2 && img_bit;
    end
  end

  // Check the bits shifted out
  assign ps_data_out = (ps_out_q < DATA_BITS);
  assign ps_tail_d = {chain.bit_out, ps_tail_q};
  assign ps_err_d = ps_err_q || (ps_pass2 && ps_data_out && chain.bit_out);
  assign ps_end = ps_active && chain.ack && (ps_out_q == LAST_OUT);
  assign ps_ok = (ps_tail_d == OBR_MARKER) && !ps_err_d;

  // Walk the chain image
  assign img_restart = (step_q == STEP_START) || (step_q == STEP_FUSE) ||
      (step_q == STEP_PASS1 && ps_end);
  assign img_advance = ps_issue && ps_walk;
  assign img_fetch_en = (step_q == STEP_PASS2);
  assign rd_spares = obr_spares_t'({tbl.rdata.io, tbl.rdata.row});
  assign img_fetch_take = img_fetch_req && !tb_req_q;
  assign img_capture = (step_q == STEP_PASS1) && (op_q == OBR_LSTATE_BOOT) && chain.ack && ps_data_out;

  obm_repair_loader_image #(
      .NUM_MEMS(NUM_MEMS),
      .GEOM    (GEOM),
      .FLIGHT  (FLIGHT)
  ) u_image (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .restart_i   (img_restart),
      .advance_i   (img_advance),
      .seg_last_o  (img_seg_last),
      .step_ready_o(img_step_ready),
      .end_busy_o  (img_end_busy),
      .bit_ready_o (img_bit_ready),
      .bit_o       (img_bit),
      .fetch_en_i  (img_fetch_en),
      .fetch_req_o (img_fetch_req),
      .fetch_addr_o(img_fetch_addr),
      .fetch_take_i(img_fetch_take),
      .rvalid_i    (tbl.rvalid),
      .rspares_i   (rd_spares),
      .capture_i   (img_capture),
      .bit_out_i   (chain.bit_out),
      .row_push_o  (img_push),
      .row_addr_o  (img_row_addr),
      .row_o       (img_row)
  );

  // Check a fuse record and merge it into its row
  assign fz_done   = (step_q == STEP_FUSE) && fuse.done;
  assign fz_record = fz_done && (fuse.result == OBR_FRES_RECORD);
  assign mg_spare  = {mg_rec_q.kind == OBR_KIND_IO, mg_rec_q.index};
  assign mg_info   = MEM_INFO[mg_rec_q.mem[TAW-1:0]];

  always_comb begin
    mg_valid = (mg_rec_q.kind == OBR_KIND_ROW || mg_rec_q.kind == OBR_KIND_IO) &&
        (32'(mg_rec_q.mem) < NUM_MEMS) && mg_info.present[mg_spare];
    if (mg_rec_q.kind == OBR_KIND_IO) begin
      mg_valid = mg_valid && ((OBR_ADDR_W + 1)'(mg_rec_q.addr) < (OBR_ADDR_W + 1)'(mg_info.width));
    end else begin
      mg_valid = mg_valid && ((OBR_ADDR_W + 1)'(mg_rec_q.addr) < mg_info.rows);
    end
  end

  always_comb begin
    obr_spares_t spares;
    spares = rd_spares;
    if (spares[mg_spare].in_mem) begin
      spares[mg_spare].fused = (spares[mg_spare].addr == mg_rec_q.addr);
    end else begin
      spares[mg_spare].en     = 1'b1;
      spares[mg_spare].addr   = mg_rec_q.addr;
      spares[mg_spare].in_mem = 1'b0;
      spares[mg_spare].fused  = 1'b1;
    end
    mg_row = spares_row(tbl.rdata.state, spares);
  end

  assign mg_finish = ((mg_state_q == MERGE_WRITE) && tbl.gnt) ||
      ((mg_state_q == MERGE_CHECK) && !mg_valid);
  assign mg_take_buf = buf_valid_q && (mg_finish || mg_state_q == MERGE_IDLE);
  assign buf_valid_d = (buf_valid_q && !mg_take_buf) || (fz_record && mg_state_q != MERGE_IDLE);
  assign fz_more_d = fz_more_q && !(fz_done && fu_word_q == LAST_WORD);

  // Row after the final walk
  always_comb begin
    obr_spares_t spares;
    obr_state_e  state;
    logic        any_en;
    logic        pending;
    spares  = rd_spares;
    state   = tbl.rdata.state;
    any_en  = 1'b0;
    pending = 1'b0;
    for (int spare = 0; spare < NUM_SPARES; spare++) begin
      any_en  = any_en || spares[spare].en;
      pending = pending || (spares[spare].en && !spares[spare].in_mem);
      if (walk_mode_q != WALK_BOOT_KEPT && spares[spare].en) begin
        spares[spare].in_mem = 1'b1;
      end
    end
    unique case (walk_mode_q)
      WALK_BOOT_LOADED: state = any_en ? OBR_STATE_LOADED : OBR_STATE_NOT_ANALYZED;
      WALK_BOOT_KEPT: begin
        if (pending) begin
          state = OBR_STATE_PENDING;
        end else begin
          state = any_en ? OBR_STATE_LOADED : OBR_STATE_NOT_ANALYZED;
        end
      end
      default: begin
        if (state == OBR_STATE_PENDING) begin
          state = OBR_STATE_LOADED;
        end
      end
    endcase
    wl_row = spares_row(state, spares);
  end

  // Spares to program in a row
  assign pg_present = MEM_INFO[pg_mem_q].present;
  assign pg_spares  = rd_spares;
  always_comb begin
    for (int spare = 0; spare < NUM_SPARES; spare++) begin
      pg_cand[spare] = pg_present[spare] && pg_spares[spare].en &&
          pg_spares[spare].in_mem && !pg_spares[spare].fused;
    end
  end

  assign pg_pick = obr_lowest_spare(pg_todo_q);
  assign pg_row_spares = obr_spares_t'({pg_row_q.io, pg_row_q.row});

  // Load the table request of the active step
  assign tb_free = !tb_req_q || tbl.gnt;
  always_comb begin
    obr_spares_t spares;
    spares                 = pg_row_spares;
    spares[pg_sel_q].fused = 1'b1;
    tb_load                = 1'b0;
    tb_load_we             = 1'b0;
    tb_load_addr           = '0;
    tb_load_wdata          = '0;
    unique case (step_q)
      STEP_PASS1: begin
        tb_load       = img_push;
        tb_load_we    = 1'b1;
        tb_load_addr  = img_row_addr;
        tb_load_wdata = img_row;
      end
      STEP_CLEAR: begin
        tb_load      = tb_free;
        tb_load_we   = 1'b1;
        tb_load_addr = cl_mem_q;
      end
      STEP_FUSE: begin
        tb_load       = ((mg_state_q == MERGE_READ) && !tb_req_q) ||
            ((mg_state_q == MERGE_WAIT) && tbl.rvalid);
        tb_load_we = (mg_state_q == MERGE_WAIT);
        tb_load_addr = mg_rec_q.mem[TAW-1:0];
        tb_load_wdata = mg_row;
      end
      STEP_PASS2: begin
        tb_load      = img_fetch_take;
        tb_load_addr = img_fetch_addr;
      end
      STEP_WALK: begin
        tb_load       = ((wl_phase_q == TABLE_READ) && !tb_req_q) ||
            ((wl_phase_q == TABLE_WAIT) && tbl.rvalid) ||
            ((wl_phase_q == TABLE_WRITE) && tbl.gnt && wl_mem_q != LAST_MEM);
        tb_load_we = (wl_phase_q == TABLE_WAIT);
        tb_load_addr = (wl_phase_q == TABLE_WRITE) ? wl_mem_q + 1'b1 : wl_mem_q;
        tb_load_wdata = wl_row;
      end
      STEP_PGM_READ: begin
        tb_load      = !tb_req_q;
        tb_load_addr = pg_mem_q;
      end
      STEP_PGM_FUSE: begin
        tb_load       = fuse.done && (fuse.result == OBR_FRES_OK);
        tb_load_we    = 1'b1;
        tb_load_addr  = pg_mem_q;
        tb_load_wdata = spares_row(pg_row_q.state, spares);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      tb_req_q <= 1'b0;
    end else if (tb_load) begin
      tb_req_q <= 1'b1;
    end else if (tbl.gnt) begin
      tb_req_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (tb_load) begin
      tb_we_q    <= tb_load_we;
      tb_addr_q  <= tb_load_addr;
      tb_wdata_q <= tb_load_wdata;
    end
  end

  // Merge fuse records
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      mg_state_q  <= MERGE_IDLE;
      buf_valid_q <= 1'b0;
    end else begin
      buf_valid_q <= buf_valid_d;
      unique case (mg_state_q)
        MERGE_IDLE: begin
          if (fz_record || buf_valid_q) begin
            mg_state_q <= MERGE_CHECK;
          end
        end
        MERGE_CHECK: begin
          if (mg_valid) begin
            mg_state_q <= MERGE_READ;
          end
        end
        MERGE_READ: begin
          if (!tb_req_q) begin
            mg_state_q <= MERGE_WAIT;
          end
        end
        MERGE_WAIT: begin
          if (tbl.rvalid) begin
            mg_state_q <= MERGE_WRITE;
          end
        end
        default: ;
      endcase
      if (mg_finish) begin
        mg_state_q <= buf_valid_q ? MERGE_CHECK : MERGE_IDLE;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fz_record && mg_state_q == MERGE_IDLE) begin
      mg_rec_q <= fuse.data;
    end else if (mg_take_buf) begin
      mg_rec_q <= buf_rec_q;
    end
    if (fz_record && mg_state_q != MERGE_IDLE) begin
      buf_rec_q <= fuse.data;
    end
  end

  // Sequence the operations
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      op_q              <= OBR_LSTATE_BOOT;
      step_q            <= STEP_START;
      hold_q            <= 1'b1;
      ready_q           <= 1'b0;
      fuse_next_q       <= '0;
      pass1_ok_q        <= 1'b0;
      walk_mode_q       <= WALK_BOOT_LOADED;
      err_q             <= '0;
      evt_done_q        <= 1'b0;
      evt_chain_load_q  <= 1'b0;
      evt_record_q      <= 1'b0;
      evt_verify_fail_q <= 1'b0;
      ch_req_q          <= 1'b0;
      ch_op_q           <= OBR_CHAIN_CAPTURE;
      ch_bit_q          <= 1'b0;
      fu_req_q          <= 1'b0;
      fu_op_q           <= OBR_FUSE_READ;
      fu_word_q         <= '0;
      fz_more_q         <= 1'b0;
      ps_idx_q          <= '0;
      ps_out_q          <= '0;
      ps_tail_q         <= '0;
      ps_err_q          <= 1'b0;
      cl_mem_q          <= '0;
      wl_phase_q        <= TABLE_READ;
      wl_mem_q          <= '0;
      pg_mem_q          <= '0;
      pg_todo_q         <= '0;
      pg_sel_q          <= '0;
    end else begin
      err_q               <= '0;
      evt_done_q          <= 1'b0;
      evt_chain_load_q    <= 1'b0;
      evt_record_q        <= 1'b0;
      evt_verify_fail_q   <= 1'b0;

      // Refuse or start a command
      err_q.cmd_busy      <= cmd_busy;
      err_q.cmd_slot_open <= cmd_slot_open;
      err_q.cmd_locked    <= cmd_locked;
      err_q.cmd_denied    <= cmd_denied;
      if (cmd_accept) begin
        hold_q <= 1'b1;
        if (ctl.cmd_chain_load) begin
          op_q   <= OBR_LSTATE_CHAIN_LOAD;
          step_q <= STEP_START;
        end else begin
          op_q     <= OBR_LSTATE_PROGRAM;
          step_q   <= STEP_PGM_READ;
          pg_mem_q <= '0;
        end
      end

      // Shift requests
      if (ps_issue) begin
        ch_req_q <= 1'b1;
        ch_op_q  <= OBR_CHAIN_SHIFT;
        ch_bit_q <= ps_bit;
        ps_idx_q <= ps_idx_q + 1'b1;
      end else if (chain.gnt) begin
        ch_req_q <= 1'b0;
      end
      if (ps_active && chain.ack) begin
        ps_out_q  <= ps_out_q + 1'b1;
        ps_tail_q <= ps_tail_d[OBR_MARKER_W-1:1];
        ps_err_q  <= ps_err_d;
      end

      unique case (step_q)
        STEP_START: begin
          ch_req_q <= 1'b1;
          ch_op_q  <= OBR_CHAIN_CAPTURE;
          step_q   <= STEP_CAPTURE;
        end

        STEP_CAPTURE: begin
          if (chain.ack) begin
            step_q   <= STEP_PASS1;
            ps_idx_q <= '0;
            ps_out_q <= '0;
            ps_err_q <= 1'b0;
          end
        end

        STEP_PASS1: begin
          if (ps_end) begin
            err_q.chain_pass1 <= !ps_ok;
            pass1_ok_q <= ps_ok;
            if (op_q == OBR_LSTATE_BOOT) begin
              step_q    <= ps_ok ? STEP_FUSE : STEP_CLEAR;
              cl_mem_q  <= '0;
              fz_more_q <= 1'b1;
              fu_req_q  <= ps_ok;
              fu_op_q   <= OBR_FUSE_READ;
              fu_word_q <= '0;
            end else if (ps_ok) begin
              step_q   <= STEP_PASS2;
              ps_idx_q <= '0;
              ps_out_q <= '0;
              ps_err_q <= 1'b0;
            end else begin
              step_q     <= STEP_IDLE;
              op_q       <= OBR_LSTATE_IDLE;
              hold_q     <= 1'b0;
              evt_done_q <= 1'b1;
            end
          end
        end

        STEP_CLEAR: begin
          if (tb_load) begin
            cl_mem_q <= cl_mem_q + 1'b1;
            if (cl_mem_q == LAST_MEM) begin
              step_q   <= STEP_FUSE;
              fu_req_q <= 1'b1;
            end
          end
        end

        STEP_FUSE: begin
          if (fz_done) begin
            fu_word_q <= fu_word_q + 1'b1;
            if (fuse.result != OBR_FRES_BLANK) begin
              fuse_next_q <= (FAW + 1)'(fu_word_q) + 1'b1;
            end
          end
          fz_more_q <= fz_more_d;
          fu_req_q  <= fz_more_d && !buf_valid_d;
          if (!fz_more_q && !fu_req_q && mg_state_q == MERGE_IDLE && !buf_valid_q && !tb_req_q) begin
            if (pass1_ok_q) begin
              step_q   <= STEP_PASS2;
              ps_idx_q <= '0;
              ps_out_q <= '0;
              ps_err_q <= 1'b0;
            end else begin
              step_q      <= STEP_WALK;
              walk_mode_q <= WALK_BOOT_KEPT;
              wl_phase_q  <= TABLE_READ;
              wl_mem_q    <= '0;
            end
          end
        end

        STEP_PASS2: begin
          if (ps_end) begin
            err_q.chain_pass2 <= !ps_ok;
            if (ps_ok) begin
              step_q   <= STEP_UPDATE;
              ch_req_q <= 1'b1;
              ch_op_q  <= OBR_CHAIN_UPDATE;
            end else if (op_q == OBR_LSTATE_BOOT) begin
              step_q      <= STEP_WALK;
              walk_mode_q <= WALK_BOOT_KEPT;
              wl_phase_q  <= TABLE_READ;
              wl_mem_q    <= '0;
            end else begin
              step_q     <= STEP_IDLE;
              op_q       <= OBR_LSTATE_IDLE;
              hold_q     <= 1'b0;
              evt_done_q <= 1'b1;
            end
          end
        end

        STEP_UPDATE: begin
          if (chain.ack) begin
            evt_chain_load_q <= 1'b1;
            step_q           <= STEP_WALK;
            walk_mode_q      <= (op_q == OBR_LSTATE_BOOT) ? WALK_BOOT_LOADED : WALK_CHAIN_LOAD;
            wl_phase_q       <= TABLE_READ;
            wl_mem_q         <= '0;
          end
        end

        STEP_WALK: begin
          unique case (wl_phase_q)
            TABLE_READ: begin
              if (tb_load) begin
                wl_phase_q <= TABLE_WAIT;
              end
            end
            TABLE_WAIT: begin
              if (tbl.rvalid) begin
                wl_phase_q <= TABLE_WRITE;
              end
            end
            default: begin
              if (tbl.gnt) begin
                wl_phase_q <= TABLE_WAIT;
                wl_mem_q   <= wl_mem_q + 1'b1;
                if (wl_mem_q == LAST_MEM) begin
                  step_q     <= STEP_IDLE;
                  op_q       <= OBR_LSTATE_IDLE;
                  hold_q     <= 1'b0;
                  ready_q    <= 1'b1;
                  evt_done_q <= 1'b1;
                end
              end
            end
          endcase
        end

        STEP_PGM_READ: begin
          if (tb_load) begin
            step_q <= STEP_PGM_WAIT;
          end
        end

        STEP_PGM_WAIT: begin
          if (tbl.rvalid) begin
            pg_row_q  <= tbl.rdata;
            pg_todo_q <= pg_cand;
            step_q    <= STEP_PGM_PICK;
          end
        end

        STEP_PGM_PICK: begin
          if (pg_todo_q == '0) begin
            pg_mem_q <= pg_mem_q + 1'b1;
            step_q   <= STEP_PGM_READ;
            if (pg_mem_q == LAST_MEM) begin
              step_q     <= STEP_IDLE;
              op_q       <= OBR_LSTATE_IDLE;
              hold_q     <= 1'b0;
              evt_done_q <= 1'b1;
            end
          end else if (fuse_next_q == ALL_WORDS) begin
            err_q.pgm_full <= 1'b1;
            step_q         <= STEP_IDLE;
            op_q           <= OBR_LSTATE_IDLE;
            hold_q         <= 1'b0;
            evt_done_q     <= 1'b1;
          end else begin
            pg_sel_q          <= pg_pick;
            fu_req_q          <= 1'b1;
            fu_op_q           <= OBR_FUSE_PROGRAM;
            fu_word_q         <= fuse_next_q[FAW-1:0];
            fu_record_q.kind  <= pg_pick[1] ? OBR_KIND_IO : OBR_KIND_ROW;
            fu_record_q.mem   <= OBR_MEM_W'(pg_mem_q);
            fu_record_q.index <= pg_pick[0];
            fu_record_q.addr  <= pg_row_spares[pg_pick].addr;
            step_q            <= STEP_PGM_FUSE;
          end
        end

        STEP_PGM_FUSE: begin
          if (fuse.done) begin
            fu_req_q <= 1'b0;
            unique case (fuse.result)
              OBR_FRES_OK: begin
                evt_record_q        <= 1'b1;
                fuse_next_q         <= fuse_next_q + 1'b1;
                pg_row_q            <= tb_load_wdata;
                pg_todo_q[pg_sel_q] <= 1'b0;
                step_q              <= STEP_PGM_WRITE;
              end
              OBR_FRES_VERIFY_FAIL: begin
                evt_verify_fail_q <= 1'b1;
                fuse_next_q       <= fuse_next_q + 1'b1;
                step_q            <= STEP_PGM_PICK;
              end
              OBR_FRES_DENIED: begin
                err_q.pgm_denied <= 1'b1;
                fuse_next_q      <= fuse_next_q + 1'b1;
                step_q           <= STEP_IDLE;
                op_q             <= OBR_LSTATE_IDLE;
                hold_q           <= 1'b0;
                evt_done_q       <= 1'b1;
              end
              default: begin
                err_q.pgm_not_blank <= 1'b1;
                fuse_next_q         <= fuse_next_q + 1'b1;
                step_q              <= STEP_IDLE;
                op_q                <= OBR_LSTATE_IDLE;
                hold_q              <= 1'b0;
                evt_done_q          <= 1'b1;
              end
            endcase
          end
        end

        STEP_PGM_WRITE: begin
          if (tbl.gnt) begin
            step_q <= STEP_PGM_PICK;
          end
        end

        default: ;
      endcase
    end
  end

  // Table, fuse and chain ports
  assign tbl.req             = tb_req_q;
  assign tbl.we              = tb_we_q;
  assign tbl.addr            = tb_addr_q;
  assign tbl.wdata           = tb_wdata_q;

  assign fuse.req            = fu_req_q;
  assign fuse.op             = fu_op_q;
  assign fuse.word           = fu_word_q;
  assign fuse.record         = fu_record_q;

  assign chain.req           = ch_req_q;
  assign chain.op            = ch_op_q;
  assign chain.bit_in        = ch_bit_q;

  // Status and events
  assign ctl.lstate          = op_q;
  assign ctl.ready           = ready_q;
  assign ctl.fuse_next       = 16'(fuse_next_q);
  assign ctl.hold            = hold_q;
  assign ctl.err_loader      = err_q;
  assign ctl.evt_done        = evt_done_q;
  assign ctl.evt_chain_load  = evt_chain_load_q;
  assign ctl.evt_record      = evt_record_q;
  assign ctl.evt_verify_fail = evt_verify_fail_q;
  assign repair_ready_o      = ready_q;

endmodule
