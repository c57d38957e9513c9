// Repair loader chain image

module obm_repair_loader_image
  import obm_repair_pkg::*;
#(
    parameter  int unsigned     NUM_MEMS = 8,
    parameter  obr_geom_table_t GEOM     = OBR_DEFAULT_GEOM,
    parameter  int unsigned     FLIGHT   = 4,
    localparam int unsigned     TAW      = obr_table_aw(NUM_MEMS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Walker over the chain bits, segment NUM_MEMS-1 first
    input  logic restart_i,
    input  logic advance_i,
    output logic seg_last_o,
    output logic step_ready_o,
    output logic end_busy_o,
    output logic bit_ready_o,
    output logic bit_o,

    // Image rows read ahead of the walker
    input  logic                  fetch_en_i,
    output logic                  fetch_req_o,
    output logic        [TAW-1:0] fetch_addr_o,
    input  logic                  fetch_take_i,
    input  logic                  rvalid_i,
    input  obr_spares_t           rspares_i,

    // Bits shifted out in the order walked, one row as each segment completes
    input  logic               capture_i,
    input  logic               bit_out_i,
    output logic               row_push_o,
    output logic     [TAW-1:0] row_addr_o,
    output obr_row_t           row_o
);

  localparam int unsigned INFO_ROWS = 1 << TAW;
  localparam int unsigned NUM_SPARES = OBR_NUM_SPARES;
  localparam int unsigned POS_W = obr_log2(OBR_ADDR_W + 1);
  localparam logic [TAW-1:0] LAST_MEM = TAW'(NUM_MEMS - 1);
  localparam int unsigned FLIGHT_W = obr_log2(FLIGHT);

  // Segment layout of each memory
  typedef struct packed {
    logic [NUM_SPARES-1:0] present;
    logic [3:0]            row_bits;
    logic [3:0]            io_bits;
  } seg_info_t;

  typedef seg_info_t [INFO_ROWS-1:0] info_table_t;

  function automatic info_table_t build_info(obr_geom_table_t geom);
    info_table_t table_out = '0;
    for (int unsigned mem = 0; mem < NUM_MEMS; mem++) begin
      table_out[mem].present  = obr_spares_present(geom[mem]);
      table_out[mem].row_bits = 4'(obr_row_bits(geom[mem]));
      table_out[mem].io_bits  = 4'(obr_io_bits(geom[mem]));
    end
    return table_out;
  endfunction

  localparam info_table_t SEG_INFO = build_info(GEOM);

  // Walker position of a bit in flight
  typedef struct packed {
    logic             last;
    logic [2:0]       field;
    logic [POS_W-1:0] pos;
  } flight_t;

  // Walker: segment, field (0 the loaded flag, 1 + spare) and bit in the field
  logic        [       TAW-1:0] seg_q;
  logic        [           2:0] field_q;
  logic        [     POS_W-1:0] pos_q;
  seg_info_t                    info_q;
  seg_info_t                    info_next_q;
  logic        [NUM_SPARES-1:0] above;
  logic        [     POS_W-1:0] last_pos;
  logic                         field_end;
  logic                         cross_q;

  // Bits in flight, oldest at the read pointer, and the segment whose last bit is in flight
  flight_t     [    FLIGHT-1:0] fl_q;
  logic        [  FLIGHT_W-1:0] fl_wr_q;
  logic        [  FLIGHT_W-1:0] fl_rd_q;
  flight_t                      fl_head;
  logic                         end_busy_q;
  logic        [       TAW-1:0] end_seg_q;
  seg_info_t                    end_info_q;

  // Segment being captured
  logic                         cap_loaded_q;
  obr_spares_t                  cap_spares_q;
  logic                         cap_loaded_d;
  obr_spares_t                  cap_spares_d;

  // Rows for the image
  logic        [       TAW-1:0] rd_seg_q;
  logic                         rd_more_q;
  logic                         rd_wait_q;
  logic        [       TAW-1:0] nxt_tag_q;
  logic                         nxt_valid_q;
  obr_spares_t                  nxt_spares_q;
  logic        [       TAW-1:0] cur_tag_q;
  logic                         cur_valid_q;
  obr_spares_t                  cur_spares_q;
  logic                         cur_hit;
  logic                         cur_swap;
  logic        [  OBR_ADDR_W:0] image_field;

  // Find the end of the field and of the segment
  always_comb begin
    above = info_q.present & (NUM_SPARES'('1) << field_q);
    if (field_q == 3'd0) begin
      last_pos = '0;
    end else if (field_q <= 3'd2) begin
      last_pos = POS_W'(info_q.row_bits);
    end else begin
      last_pos = POS_W'(info_q.io_bits);
    end
    field_end = (pos_q == last_pos);
  end

  assign seg_last_o = field_end && (above == '0);

  // Step the walker
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      seg_q   <= LAST_MEM;
      field_q <= '0;
      pos_q   <= '0;
      info_q  <= SEG_INFO[LAST_MEM];
    end else if (advance_i) begin
      if (!field_end) begin
        pos_q <= pos_q + 1'b1;
      end else if (above != '0) begin
        field_q <= 3'(obr_lowest_spare(above)) + 3'd1;
        pos_q   <= '0;
      end else begin
        seg_q   <= seg_q - 1'b1;
        field_q <= '0;
        pos_q   <= '0;
        info_q  <= info_next_q;
      end
    end
  end

  // Look up the next segment a cycle ahead. The lookup is a cycle stale after a restart or a
  // segment change, so a segment of one bit entered in the last cycle holds its step.
  always_ff @(posedge clk_i) begin
    info_next_q <= SEG_INFO[seg_q-1'b1];
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cross_q <= 1'b1;
    end else begin
      cross_q <= restart_i || (advance_i && seg_last_o);
    end
  end

  assign step_ready_o = !(cross_q && seg_last_o);

  // Image bit at the walker, the loaded flag position is 0
  assign cur_hit = cur_valid_q && (cur_tag_q == seg_q);
  assign image_field = {cur_spares_q[field_q[1:0]-2'd1].addr, cur_spares_q[field_q[1:0]-2'd1].en};
  assign bit_o = (field_q != 3'd0) && image_field[pos_q];
  assign bit_ready_o = (field_q == 3'd0) || cur_hit;

  // Queue the position of each bit walked until its acknowledge
  always_ff @(posedge clk_i) begin
    if (!rst_ni || restart_i) begin
      fl_wr_q    <= '0;
      fl_rd_q    <= '0;
      end_busy_q <= 1'b0;
    end else begin
      if (advance_i) begin
        fl_wr_q <= fl_wr_q + 1'b1;
      end
      if (capture_i) begin
        fl_rd_q <= fl_rd_q + 1'b1;
      end
      if (advance_i && seg_last_o) begin
        end_busy_q <= 1'b1;
      end else if (row_push_o) begin
        end_busy_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (advance_i) begin
      fl_q[fl_wr_q] <= '{last: seg_last_o, field: field_q, pos: pos_q};
    end
    if (advance_i && seg_last_o) begin
      end_seg_q  <= seg_q;
      end_info_q <= info_q;
    end
  end

  assign fl_head    = fl_q[fl_rd_q];
  assign end_busy_o = end_busy_q;

  // Collect the bits of the captured segment
  always_comb begin
    cap_loaded_d = cap_loaded_q;
    cap_spares_d = cap_spares_q;
    if (fl_head.field == 3'd0) begin
      cap_loaded_d = bit_out_i;
    end else if (fl_head.pos == '0) begin
      cap_spares_d[fl_head.field[1:0]-2'd1].en = bit_out_i;
    end else begin
      cap_spares_d[fl_head.field[1:0]-2'd1].addr[fl_head.pos-POS_W'(1)] = bit_out_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (capture_i) begin
      cap_loaded_q <= cap_loaded_d;
      cap_spares_q <= cap_spares_d;
    end
  end

  // Build its row, spares of a loaded segment in the memory and the rest off
  always_comb begin
    obr_spares_t spares;
    for (int spare = 0; spare < NUM_SPARES; spare++) begin
      logic [3:0] bits;
      bits = (spare < 2) ? end_info_q.row_bits : end_info_q.io_bits;
      spares[spare] = '0;
      if (cap_loaded_d && end_info_q.present[spare] && cap_spares_d[spare].en) begin
        spares[spare].en     = 1'b1;
        spares[spare].addr   = cap_spares_d[spare].addr & OBR_ADDR_W'((15'd1 << bits) - 15'd1);
        spares[spare].in_mem = 1'b1;
      end
    end
    row_o.state = OBR_STATE_NOT_ANALYZED;
    {row_o.io, row_o.row} = spares;
  end

  assign row_push_o   = capture_i && fl_head.last;
  assign row_addr_o   = end_seg_q;

  // Read rows in chain order and swap one in when the walker leaves its segment
  assign fetch_req_o  = fetch_en_i && rd_more_q && !nxt_valid_q && !rd_wait_q;
  assign fetch_addr_o = rd_seg_q;
  assign cur_swap     = nxt_valid_q && !cur_hit;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || !fetch_en_i) begin
      rd_seg_q    <= LAST_MEM;
      rd_more_q   <= 1'b1;
      rd_wait_q   <= 1'b0;
      nxt_valid_q <= 1'b0;
      cur_valid_q <= 1'b0;
    end else begin
      if (fetch_take_i) begin
        rd_seg_q  <= rd_seg_q - 1'b1;
        rd_more_q <= (rd_seg_q != '0);
        rd_wait_q <= 1'b1;
      end
      if (rvalid_i) begin
        rd_wait_q   <= 1'b0;
        nxt_valid_q <= 1'b1;
      end else if (cur_swap) begin
        nxt_valid_q <= 1'b0;
      end
      if (cur_swap) begin
        cur_valid_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fetch_take_i) begin
      nxt_tag_q <= rd_seg_q;
    end
    if (fetch_en_i && rvalid_i) begin
      nxt_spares_q <= rspares_i;
    end
    if (cur_swap) begin
      cur_tag_q    <= nxt_tag_q;
      cur_spares_q <= nxt_spares_q;
    end
  end

endmodule
