// Repair fail-record analyzer

module obm_repair_analyzer
  import obm_repair_pkg::*;
#(
    parameter  int unsigned     NUM_MEMS  = 8,
    parameter  obr_geom_table_t GEOM      = OBR_DEFAULT_GEOM,
    parameter  int unsigned     NUM_SLOTS = 8,
    localparam int unsigned     MAX_W     = obr_max_width(GEOM, NUM_MEMS)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       fs_valid_i,
    output logic                                       fs_ready_o,
    input  logic                      [           1:0] fs_kind_i,
    input  logic                      [ OBR_MEM_W-1:0] fs_mem_i,
    input  logic                      [OBR_ADDR_W-1:0] fs_addr_i,
    input  logic                      [     MAX_W-1:0] fs_mask_i,
           obm_repair_tbl_if.user                      tbl,
           obm_repair_ctl_if.analyzer                  ctl
);

  localparam int unsigned TAW = obr_table_aw(NUM_MEMS);
  localparam int unsigned NUM_SUBS = 6;
  localparam int unsigned CHOICE_W = 3;
  localparam int unsigned SLOT_W = (NUM_SLOTS > 1) ? obr_log2(NUM_SLOTS) : 1;
  localparam int unsigned MEM_IDX_W = (NUM_MEMS > 1) ? obr_log2(NUM_MEMS) : 1;
  localparam int unsigned MEM_SPAN = 1 << MEM_IDX_W;
  localparam int unsigned GROUP_W = 16;
  localparam int unsigned POS_W = $clog2(GROUP_W);
  localparam int unsigned NUM_GROUPS = (MAX_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned DEPTH_W = OBR_ADDR_W + 1;
  localparam int unsigned WIDTH_W = 8;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_OPEN    = 2'd1,
    SLOT_CLOSING = 2'd2
  } slot_state_e;

  typedef struct packed {
    obr_rec_kind_e         kind;
    logic [OBR_MEM_W-1:0]  mem;
    logic [OBR_ADDR_W-1:0] addr;
    logic [MAX_W-1:0]      mask;
  } record_t;

  typedef struct packed {
    logic [1:0]                 row_valid;
    logic [1:0][OBR_ADDR_W-1:0] row_addr;
    logic [1:0]                 io_valid;
    logic [1:0][OBR_IO_W-1:0]   io_addr;
    logic [2:0]                 pos;
    logic                       failed;
  } sub_t;

  // Per-memory constants
  typedef logic [MEM_SPAN-1:0][DEPTH_W-1:0] depth_table_t;
  typedef logic [MEM_SPAN-1:0][WIDTH_W-1:0] width_table_t;
  typedef logic [MEM_SPAN-1:0][1:0] small_table_t;

  function automatic depth_table_t depth_table();
    depth_table_t table_out = '0;
    for (int unsigned k = 0; k < NUM_MEMS; k++) table_out[k] = DEPTH_W'(GEOM[k].depth);
    return table_out;
  endfunction

  function automatic width_table_t width_table();
    width_table_t table_out = '0;
    for (int unsigned k = 0; k < NUM_MEMS; k++) table_out[k] = WIDTH_W'(GEOM[k].width);
    return table_out;
  endfunction

  function automatic small_table_t shift_table();
    small_table_t table_out = '0;
    for (int unsigned k = 0; k < NUM_MEMS; k++) table_out[k] = 2'(obr_log2(GEOM[k].row_mux));
    return table_out;
  endfunction

  function automatic small_table_t spare_row_table();
    small_table_t table_out = '0;
    for (int unsigned k = 0; k < NUM_MEMS; k++) table_out[k] = 2'(GEOM[k].spare_rows);
    return table_out;
  endfunction

  function automatic small_table_t spare_io_table();
    small_table_t table_out = '0;
    for (int unsigned k = 0; k < NUM_MEMS; k++) table_out[k] = 2'(GEOM[k].spare_ios);
    return table_out;
  endfunction

  localparam depth_table_t DEPTHS = depth_table();
  localparam width_table_t WIDTHS = width_table();
  localparam small_table_t SHIFTS = shift_table();
  localparam small_table_t SPARE_ROWS = spare_row_table();
  localparam small_table_t SPARE_IOS = spare_io_table();

  // Slots
  slot_state_e   [         NUM_SLOTS-1:0]                           slot_state_q;
  logic          [         NUM_SLOTS-1:0][OBR_MEM_W-1:0]            slot_mem_q;
  obr_row_t      [         NUM_SLOTS-1:0]                           slot_row_q;
  logic          [         NUM_SLOTS-1:0][          1:0]            slot_free_row_q;
  logic          [         NUM_SLOTS-1:0][          1:0]            slot_free_io_q;
  sub_t          [         NUM_SLOTS-1:0][ NUM_SUBS-1:0]            slot_sub_q;

  // Front
  logic                                                             ready_q;
  logic                                                             clear_q;
  logic                                                             sk_valid_q;
  record_t                                                          sk_q;
  logic                                                             lk_valid_q;
  record_t                                                          lk_q;
  logic                                                             take;
  record_t                                                          fs_record;

  // Lookup stage
  logic          [         MEM_IDX_W-1:0]                           lk_mem_idx;
  logic                                                             lk_range;
  logic          [          MEM_SPAN-1:0]                           addr_over;
  logic          [             MAX_W-1:0]                           bit_over;
  logic          [         NUM_SLOTS-1:0]                           tag_hit;
  logic          [         NUM_SLOTS-1:0]                           open_hit;
  logic          [         NUM_SLOTS-1:0]                           closing_hit;
  logic          [         NUM_SLOTS-1:0]                           slot_free;
  logic          [         NUM_SLOTS-1:0]                           free_first;
  logic                                                             any_closing;
  logic          [            SLOT_W-1:0]                           open_slot;
  logic          [            SLOT_W-1:0]                           free_slot;
  logic                                                             lk_pass;
  logic                                                             lk_wait;
  logic                                                             lk_drop;
  logic                                                             lk_go;
  logic                                                             lk_load;
  obr_err_t                                                         lk_err;
  logic          [NUM_GROUPS*GROUP_W-1:0]                           lk_mask_wide;
  logic          [        NUM_GROUPS-1:0][          4:0][POS_W-1:0] lk_pos;
  logic          [        NUM_GROUPS-1:0][          5:0]            lk_count;

  // Reduce stage
  logic                                                             s2_valid_q;
  obr_rec_kind_e                                                    s2_kind_q;
  logic          [               TAW-1:0]                           s2_mem_q;
  logic          [            SLOT_W-1:0]                           s2_slot_q;
  logic          [        OBR_ADDR_W-1:0]                           s2_row_q;
  logic          [        NUM_GROUPS-1:0][          4:0][POS_W-1:0] s2_pos_q;
  logic          [        NUM_GROUPS-1:0][          5:0]            s2_count_q;
  logic          [                   1:0]                           s2_spare_rows_q;
  logic          [                   1:0]                           s2_spare_ios_q;
  logic          [                   4:0][ OBR_IO_W-1:0]            s2_io;
  logic          [                   2:0]                           s2_io_count;
  logic                                                             s2_go;
  logic                                                             s2_free;

  // State stage
  logic                                                             s3_valid_q;
  obr_rec_kind_e                                                    s3_kind_q;
  logic          [            SLOT_W-1:0]                           s3_slot_q;
  logic          [        OBR_ADDR_W-1:0]                           s3_row_q;
  logic          [                   4:0][ OBR_IO_W-1:0]            s3_io_q;
  logic          [                   2:0]                           s3_io_count_q;
  sub_t          [          NUM_SUBS-1:0]                           s3_sub;
  sub_t          [          NUM_SUBS-1:0]                           s3_sub_next;
  logic          [          NUM_SUBS-1:0][          2:0]            s3_new_spares;
  logic          [          CHOICE_W-1:0]                           s3_choice;
  logic                                                             s3_all_failed;
  logic                                                             s3_fail_fire;
  logic                                                             s3_end_fire;
  logic                                                             s3_free;

  // Result and write stages
  logic                                                             s4_valid_q;
  logic          [            SLOT_W-1:0]                           s4_slot_q;
  logic          [          CHOICE_W-1:0]                           s4_choice_q;
  logic                                                             s4_all_failed_q;
  obr_row_t                                                         s4_row;
  logic                                                             s4_free;
  logic                                                             wr_valid_q;
  logic          [            SLOT_W-1:0]                           wr_slot_q;
  obr_row_t                                                         wr_row_q;
  logic                                                             wr_free;

  // Table port
  logic                                                             rd_pend_q;
  logic                                                             present_read;
  logic                                                             present_write;
  logic                                                             read_done;
  logic                                                             write_done;
  logic                                                             init_q;
  logic          [            SLOT_W-1:0]                           init_slot_q;
  logic          [                   1:0]                           init_spare_rows_q;
  logic          [                   1:0]                           init_spare_ios_q;
  logic          [                   1:0]                           init_free_row;
  logic          [                   1:0]                           init_free_io;
  sub_t                                                             init_sub;

  // Events
  logic                                                             clear_wait;
  logic                                                             clear_done;
  logic                                                             pipe_busy;
  obr_err_t                                                         err_q;
  logic                                                             evt_analysis_q;
  logic                                                             evt_unrepairable_q;
  logic                                                             lk_begin_live;
  logic                                                             sk_begin_live;
  logic          [                   4:0]                           slots_total;
  logic          [                   4:0]                           slots_used;

  // Accept records into the lookup stage, or into the skid register while lookup stalls.
  // The skid register lets ready come from a flop and still take the record of a stall cycle.
  assign take = fs_valid_i && fs_ready_o;
  assign lk_load = !lk_valid_q || lk_go;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      lk_valid_q <= 1'b0;
      sk_valid_q <= 1'b0;
    end else begin
      if (lk_load) begin
        lk_valid_q <= sk_valid_q || take;
        sk_valid_q <= sk_valid_q && take;
      end else begin
        sk_valid_q <= sk_valid_q || take;
      end
    end
  end

  assign fs_record = record_t'{
          kind: obr_rec_kind_e'(fs_kind_i),
          mem: fs_mem_i,
          addr: fs_addr_i,
          mask: fs_mask_i
      };

  always_ff @(posedge clk_i) begin
    if (lk_load) begin
      lk_q <= sk_valid_q ? sk_q : fs_record;
    end
    if (take && !lk_load) begin
      sk_q <= fs_record;
    end
  end

  // Hold the stream while the skid register is full or a clear drains
  assign clear_wait = (ctl.cmd_clear || clear_q) && (pipe_busy || take);
  assign clear_done = (ctl.cmd_clear || clear_q) && !pipe_busy && !take;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      clear_q <= 1'b0;
    end else begin
      clear_q <= clear_wait;
      ready_q <= !(lk_load ? (sk_valid_q && take) : (sk_valid_q || take)) && !clear_wait;
    end
  end

  // Gate ready with the reset input as well, because the synchronous reset clears ready_q
  // only at the first edge of the reset
  assign fs_ready_o = ready_q && !ctl.hold && rst_ni;

  // Check the record against the memory's geometry
  assign lk_mem_idx = lk_q.mem[MEM_IDX_W-1:0];

  always_comb begin
    for (int unsigned k = 0; k < MEM_SPAN; k++) begin
      addr_over[k] = ({1'b0, lk_q.addr} >= DEPTHS[k]);
    end
    for (int unsigned b = 0; b < MAX_W; b++) begin
      bit_over[b] = lk_q.mask[b] && (WIDTH_W'(b) >= WIDTHS[lk_mem_idx]);
    end
  end

  assign lk_range = (lk_q.kind == OBR_REC_BAD) || (32'(lk_q.mem) >= NUM_MEMS) ||
      ((lk_q.kind == OBR_REC_FAIL) && (addr_over[lk_mem_idx] || (|bit_over)));

  // Compare every slot tag and find the lowest free slot
  assign free_first = slot_free & (~slot_free + 1'b1);

  always_comb begin
    any_closing = 1'b0;
    open_slot   = '0;
    free_slot   = '0;
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      tag_hit[s]     = (slot_mem_q[s] == lk_q.mem);
      open_hit[s]    = (slot_state_q[s] == SLOT_OPEN) && tag_hit[s];
      closing_hit[s] = (slot_state_q[s] == SLOT_CLOSING) && tag_hit[s];
      slot_free[s]   = (slot_state_q[s] == SLOT_FREE);
      any_closing    = any_closing || (slot_state_q[s] == SLOT_CLOSING);
      if (open_hit[s]) begin
        open_slot = open_slot | SLOT_W'(s);
      end
    end
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (free_first[s]) begin
        free_slot = free_slot | SLOT_W'(s);
      end
    end
  end

  // Sort the record into pass, wait and drop. A BEGIN waits while its memory's slot, or the
  // only slot it could get, is closing, so that END's table write comes first.
  always_comb begin
    lk_err  = '0;
    lk_pass = 1'b0;
    lk_wait = 1'b0;
    if (lk_range) begin
      lk_err.stream_range = 1'b1;
    end else if (lk_q.kind == OBR_REC_BEGIN) begin
      if (|open_hit) begin
        lk_err.stream_begin_open = 1'b1;
      end else if (|closing_hit) begin
        lk_wait = 1'b1;
      end else if (|slot_free) begin
        lk_pass = 1'b1;
      end else if (any_closing) begin
        lk_wait = 1'b1;
      end else begin
        lk_err.stream_begin_full = 1'b1;
      end
    end else if (|open_hit) begin
      lk_pass = 1'b1;
    end else begin
      lk_err.stream_no_slot = 1'b1;
    end
  end

  assign lk_drop = lk_valid_q && !lk_pass && !lk_wait;
  assign lk_go   = lk_valid_q && (lk_drop || (lk_pass && s2_free));

  // Reduce each 16-bit group of the mask
  always_comb begin
    lk_mask_wide = '0;
    lk_mask_wide[MAX_W-1:0] = lk_q.mask;
  end

  for (genvar g = 0; g < NUM_GROUPS; g++) begin : gen_group
    obm_repair_mask_group #(
        .GROUP_W(GROUP_W)
    ) u_group (
        .bits_i (lk_mask_wide[g*GROUP_W+:GROUP_W]),
        .pos_o  (lk_pos[g]),
        .count_o(lk_count[g])
    );
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s2_valid_q <= 1'b0;
    end else if (s2_free) begin
      s2_valid_q <= lk_pass && lk_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s2_free) begin
      s2_kind_q       <= lk_q.kind;
      s2_mem_q        <= TAW'(lk_q.mem);
      s2_slot_q       <= (lk_q.kind == OBR_REC_BEGIN) ? free_slot : open_slot;
      s2_row_q        <= lk_q.addr >> SHIFTS[lk_mem_idx];
      s2_pos_q        <= lk_pos;
      s2_count_q      <= lk_count;
      s2_spare_rows_q <= SPARE_ROWS[lk_mem_idx];
      s2_spare_ios_q  <= SPARE_IOS[lk_mem_idx];
    end
  end

  // Merge the groups into the first five failing IOs
  obm_repair_mask_merge #(
      .NUM_GROUPS(NUM_GROUPS),
      .GROUP_W   (GROUP_W)
  ) u_merge (
      .pos_i     (s2_pos_q),
      .count_i   (s2_count_q),
      .io_o      (s2_io),
      .io_count_o(s2_io_count)
  );

  // Give END's write the port ahead of BEGIN's read. A read that was presented and not granted
  // keeps the port request, because a request must stay unchanged until its grant.
  assign present_read = s2_valid_q && (s2_kind_q == OBR_REC_BEGIN) && (!wr_valid_q || rd_pend_q);
  assign present_write = wr_valid_q && !present_read;
  assign read_done = present_read && tbl.gnt;
  assign write_done = present_write && tbl.gnt;

  assign tbl.req = present_read || present_write;
  assign tbl.we = present_write;
  assign tbl.addr = present_write ? TAW'(slot_mem_q[wr_slot_q]) : s2_mem_q;
  assign tbl.wdata = wr_row_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      rd_pend_q <= 1'b0;
      init_q    <= 1'b0;
    end else begin
      rd_pend_q <= present_read && !tbl.gnt;
      init_q    <= read_done;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_done) begin
      init_slot_q       <= s2_slot_q;
      init_spare_rows_q <= s2_spare_rows_q;
      init_spare_ios_q  <= s2_spare_ios_q;
    end
  end

  // Advance the stages, BEGIN ends here with its read
  assign wr_free = !wr_valid_q || write_done;
  assign s4_free = !s4_valid_q || wr_free;
  assign s3_free = !s3_valid_q || (s3_kind_q == OBR_REC_FAIL) || s4_free;
  assign s2_go   = s2_valid_q && ((s2_kind_q == OBR_REC_BEGIN) ? read_done : s3_free);
  assign s2_free = !s2_valid_q || s2_go;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s3_valid_q <= 1'b0;
    end else if (s3_free) begin
      s3_valid_q <= s2_go && (s2_kind_q != OBR_REC_BEGIN);
    end
  end

  always_ff @(posedge clk_i) begin
    if (s3_free) begin
      s3_kind_q     <= s2_kind_q;
      s3_slot_q     <= s2_slot_q;
      s3_row_q      <= s2_row_q;
      s3_io_q       <= s2_io;
      s3_io_count_q <= s2_io_count;
    end
  end

  // Step the six sub-analyzers of the slot
  assign s3_sub = slot_sub_q[s3_slot_q];

  for (genvar n = 0; n < NUM_SUBS; n++) begin : gen_sub
    obm_repair_sub_ana #(
        .ORDER(n)
    ) u_sub (
        .free_row_i  (slot_free_row_q[s3_slot_q]),
        .free_io_i   (slot_free_io_q[s3_slot_q]),
        .row_i       (s3_row_q),
        .io_i        (s3_io_q),
        .io_count_i  (s3_io_count_q),
        .row_valid_i (s3_sub[n].row_valid),
        .row_addr_i  (s3_sub[n].row_addr),
        .io_valid_i  (s3_sub[n].io_valid),
        .io_addr_i   (s3_sub[n].io_addr),
        .pos_i       (s3_sub[n].pos),
        .failed_i    (s3_sub[n].failed),
        .row_valid_o (s3_sub_next[n].row_valid),
        .row_addr_o  (s3_sub_next[n].row_addr),
        .io_valid_o  (s3_sub_next[n].io_valid),
        .io_addr_o   (s3_sub_next[n].io_addr),
        .pos_o       (s3_sub_next[n].pos),
        .failed_o    (s3_sub_next[n].failed),
        .new_spares_o(s3_new_spares[n])
    );
  end

  assign s3_fail_fire = s3_valid_q && (s3_kind_q == OBR_REC_FAIL);
  assign s3_end_fire  = s3_valid_q && (s3_kind_q == OBR_REC_END) && s4_free;

  // Choose the order with the fewest new spares, the lowest order among equals
  always_comb begin
    logic [4:0] seen;
    logic [4:0] seen_first;
    logic [NUM_SUBS-1:0] fewest;
    logic [NUM_SUBS-1:0] fewest_first;
    seen = '0;
    for (int unsigned n = 0; n < NUM_SUBS; n++) begin
      if (!s3_sub[n].failed) begin
        seen[s3_new_spares[n]] = 1'b1;
      end
    end
    seen_first = seen & (~seen + 1'b1);
    for (int unsigned n = 0; n < NUM_SUBS; n++) begin
      fewest[n] = !s3_sub[n].failed && seen_first[s3_new_spares[n]];
    end
    fewest_first = fewest & (~fewest + 1'b1);
    s3_choice = '0;
    for (int unsigned n = 0; n < NUM_SUBS; n++) begin
      if (fewest_first[n]) begin
        s3_choice = s3_choice | CHOICE_W'(n);
      end
    end
    s3_all_failed = (seen == '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      s4_valid_q <= 1'b0;
    end else if (s4_free) begin
      s4_valid_q <= s3_end_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (s4_free) begin
      s4_slot_q       <= s3_slot_q;
      s4_choice_q     <= s3_choice;
      s4_all_failed_q <= s3_all_failed;
    end
  end

  // Add the chosen spares to the row read at BEGIN. The slot is read again here, which is safe
  // because a closing slot takes no more FAIL records.
  always_comb begin
    logic [1:0] chosen_row_valid;
    logic [1:0][OBR_ADDR_W-1:0] chosen_row_addr;
    logic [1:0] chosen_io_valid;
    logic [1:0][OBR_IO_W-1:0] chosen_io_addr;
    logic any_enabled;
    logic any_pending;
    chosen_row_valid = slot_sub_q[s4_slot_q][s4_choice_q].row_valid;
    chosen_row_addr = slot_sub_q[s4_slot_q][s4_choice_q].row_addr;
    chosen_io_valid = slot_sub_q[s4_slot_q][s4_choice_q].io_valid;
    chosen_io_addr = slot_sub_q[s4_slot_q][s4_choice_q].io_addr;
    s4_row = slot_row_q[s4_slot_q];
    if (!s4_all_failed_q) begin
      for (int unsigned i = 0; i < 2; i++) begin
        if (chosen_row_valid[i] && slot_free_row_q[s4_slot_q][i]) begin
          s4_row.row[i] = obr_spare_t'{
              fused: 1'b0,
              in_mem: 1'b0,
              addr: chosen_row_addr[i],
              en: 1'b1
          };
        end
        if (chosen_io_valid[i] && slot_free_io_q[s4_slot_q][i]) begin
          s4_row.io[i] = obr_spare_t'{
              fused: 1'b0,
              in_mem: 1'b0,
              addr: OBR_ADDR_W'(chosen_io_addr[i]),
              en: 1'b1
          };
        end
      end
    end
    any_enabled = 1'b0;
    any_pending = 1'b0;
    for (int unsigned i = 0; i < 2; i++) begin
      any_enabled = any_enabled || s4_row.row[i].en || s4_row.io[i].en;
      any_pending = any_pending || (s4_row.row[i].en && !s4_row.row[i].in_mem) ||
          (s4_row.io[i].en && !s4_row.io[i].in_mem);
    end
    if (s4_all_failed_q) begin
      s4_row.state = OBR_STATE_UNREPAIRABLE;
    end else if (any_pending) begin
      s4_row.state = OBR_STATE_PENDING;
    end else if (any_enabled) begin
      s4_row.state = OBR_STATE_LOADED;
    end else begin
      s4_row.state = OBR_STATE_CLEAN;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wr_valid_q <= 1'b0;
    end else if (wr_free) begin
      wr_valid_q <= s4_valid_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_free) begin
      wr_slot_q <= s4_slot_q;
      wr_row_q  <= s4_row;
    end
  end

  // Split the row read at BEGIN into covering, in-memory and free spares
  always_comb begin
    obr_spare_t [1:0] row;
    obr_spare_t [1:0] io;
    row = tbl.rdata.row;
    io = tbl.rdata.io;
    init_sub = '0;
    for (int unsigned i = 0; i < 2; i++) begin
      init_free_row[i] = !row[1].en && (i != 0 || !row[0].en) && (i < 32'(init_spare_rows_q));
      init_free_io[i] = !io[1].en && (i != 0 || !io[0].en) && (i < 32'(init_spare_ios_q));
      init_sub.row_valid[i] = row[i].en && !row[i].in_mem;
      init_sub.row_addr[i] = row[i].addr;
      init_sub.io_valid[i] = io[i].en && !io[i].in_mem;
      init_sub.io_addr[i] = io[i].addr[OBR_IO_W-1:0];
    end
  end

  // Update the slots. A BEGIN's load and a FAIL step never meet on one slot, because the
  // FAIL records of a new analysis follow its BEGIN.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_state_q <= '{default: SLOT_FREE};
    end else begin
      if (clear_done) begin
        slot_state_q <= '{default: SLOT_FREE};
      end
      if (write_done) begin
        slot_state_q[wr_slot_q] <= SLOT_FREE;
      end
      if (lk_go && lk_pass && (lk_q.kind == OBR_REC_BEGIN)) begin
        slot_state_q[free_slot] <= SLOT_OPEN;
      end
      if (lk_go && lk_pass && (lk_q.kind == OBR_REC_END)) begin
        slot_state_q[open_slot] <= SLOT_CLOSING;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_mem_q <= '0;
    end else if (lk_go && lk_pass && (lk_q.kind == OBR_REC_BEGIN)) begin
      slot_mem_q[free_slot] <= lk_q.mem;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      if (init_q && (32'(init_slot_q) == s)) begin
        slot_row_q[s]      <= tbl.rdata;
        slot_free_row_q[s] <= init_free_row;
        slot_free_io_q[s]  <= init_free_io;
        slot_sub_q[s]      <= '{default: init_sub};
      end else if (s3_fail_fire && (32'(s3_slot_q) == s)) begin
        slot_sub_q[s] <= s3_sub_next;
      end
    end
  end

  // Report errors, analyses and occupancy
  assign pipe_busy = sk_valid_q || lk_valid_q || s2_valid_q || s3_valid_q || s4_valid_q ||
      wr_valid_q || init_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      err_q              <= '0;
      evt_analysis_q     <= 1'b0;
      evt_unrepairable_q <= 1'b0;
    end else begin
      err_q              <= lk_drop ? lk_err : '0;
      evt_analysis_q     <= write_done;
      evt_unrepairable_q <= write_done && (wr_row_q.state == OBR_STATE_UNREPAIRABLE);
    end
  end

  // Count the BEGINs in lookup and in the skid register as well, so that SLOTS does not read 0
  // between an END's table write and the slot of a BEGIN taken after it. A BEGIN that finds
  // every slot taken waits for one of them or is dropped, so the count stops at NUM_SLOTS.
  assign lk_begin_live = lk_valid_q && (lk_q.kind == OBR_REC_BEGIN) && (lk_pass || lk_wait);
  assign sk_begin_live = sk_valid_q && (sk_q.kind == OBR_REC_BEGIN) && (32'(sk_q.mem) < NUM_MEMS);

  always_comb begin
    slots_total = 5'(lk_begin_live) + 5'(sk_begin_live);
    for (int unsigned s = 0; s < NUM_SLOTS; s++) begin
      slots_total = slots_total + 5'(slot_state_q[s] != SLOT_FREE);
    end
    slots_used = (32'(slots_total) > NUM_SLOTS) ? 5'(NUM_SLOTS) : slots_total;
  end

  assign ctl.err_ana = err_q;
  assign ctl.evt_analysis = evt_analysis_q;
  assign ctl.evt_unrepairable = evt_unrepairable_q;
  assign ctl.slots_open = slots_used;
  assign ctl.ana_busy = (slots_used != '0) || pipe_busy || take;

endmodule
