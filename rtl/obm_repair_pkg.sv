// Repair block shared definitions

package obm_repair_pkg;

  // Build limits
  localparam int unsigned OBR_MAX_MEMS = 128;
  localparam int unsigned OBR_MEM_W = 7;
  localparam int unsigned OBR_ADDR_W = 14;
  localparam int unsigned OBR_IO_W = 8;
  localparam int unsigned OBR_MAX_WIDTH = 144;
  localparam int unsigned OBR_MIN_WIDTH = 8;
  localparam int unsigned OBR_MAX_SPARES = 2;
  localparam int unsigned OBR_MAX_SLOTS = 16;
  localparam int unsigned OBR_APB_ADDR_W = 13;
  localparam int unsigned OBR_COUNT_W = 32;

  // Memory geometry, one entry per memory of a build
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
    int unsigned row_mux;
    int unsigned spare_rows;
    int unsigned spare_ios;
  } obr_geom_t;

  typedef obr_geom_t obr_geom_table_t[OBR_MAX_MEMS];

  localparam obr_geom_t OBR_DEFAULT_GEOM_ENTRY = '{
      depth: 1024,
      width: 32,
      row_mux: 4,
      spare_rows: 2,
      spare_ios: 2
  };
  localparam obr_geom_table_t OBR_DEFAULT_GEOM = '{default: OBR_DEFAULT_GEOM_ENTRY};

  // Geometry helpers, all elaboration-time
  function automatic int unsigned obr_log2(int unsigned value);
    int unsigned bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  function automatic int unsigned obr_rows(obr_geom_t geom);
    return geom.depth >> obr_log2(geom.row_mux);
  endfunction

  function automatic int unsigned obr_row_bits(obr_geom_t geom);
    int unsigned bits = obr_log2(obr_rows(geom));
    return bits == 0 ? 1 : bits;
  endfunction

  function automatic int unsigned obr_io_bits(obr_geom_t geom);
    return obr_log2(geom.width);
  endfunction

  function automatic int unsigned obr_seg_len(obr_geom_t geom);
    return 1 + geom.spare_rows * (1 + obr_row_bits(geom)) + geom.spare_ios * (1 + obr_io_bits(geom));
  endfunction

  function automatic int unsigned obr_chain_len(obr_geom_table_t geom, int unsigned num_mems);
    int unsigned total = 0;
    for (int unsigned k = 0; k < num_mems; k++) total += obr_seg_len(geom[k]);
    return total;
  endfunction

  // Table rows and address width, at least two rows so that one memory still has an address
  function automatic int unsigned obr_table_depth(int unsigned num_mems);
    return num_mems < 2 ? 2 : num_mems;
  endfunction

  function automatic int unsigned obr_table_aw(int unsigned num_mems);
    return obr_log2(obr_table_depth(num_mems));
  endfunction

  function automatic int unsigned obr_max_width(obr_geom_table_t geom, int unsigned num_mems);
    int unsigned widest = OBR_MIN_WIDTH;
    for (int unsigned k = 0; k < num_mems; k++) begin
      if (geom[k].width > widest) widest = geom[k].width;
    end
    return widest;
  endfunction

  // Fail stream record kinds
  typedef enum logic [1:0] {
    OBR_REC_BEGIN = 2'd0,
    OBR_REC_FAIL  = 2'd1,
    OBR_REC_END   = 2'd2,
    OBR_REC_BAD   = 2'd3
  } obr_rec_kind_e;

  // Repair table row
  typedef enum logic [2:0] {
    OBR_STATE_NOT_ANALYZED = 3'd0,
    OBR_STATE_CLEAN        = 3'd1,
    OBR_STATE_PENDING      = 3'd2,
    OBR_STATE_LOADED       = 3'd3,
    OBR_STATE_UNREPAIRABLE = 3'd4
  } obr_state_e;

  typedef struct packed {
    logic                  fused;
    logic                  in_mem;
    logic [OBR_ADDR_W-1:0] addr;
    logic                  en;
  } obr_spare_t;

  typedef struct packed {
    obr_state_e                         state;
    obr_spare_t [OBR_MAX_SPARES-1:0]    io;
    obr_spare_t [OBR_MAX_SPARES-1:0]    row;
  } obr_row_t;

  localparam int unsigned OBR_ROW_W = $bits(obr_row_t);

  // Spares of a row in walk and chain order: row 0, row 1, IO 0, IO 1
  localparam int unsigned OBR_NUM_SPARES = 2 * OBR_MAX_SPARES;

  typedef obr_spare_t [OBR_NUM_SPARES-1:0] obr_spares_t;

  function automatic logic [OBR_NUM_SPARES-1:0] obr_spares_present(obr_geom_t geom);
    return {geom.spare_ios >= 2, geom.spare_ios >= 1, geom.spare_rows >= 2, geom.spare_rows >= 1};
  endfunction

  function automatic logic [1:0] obr_lowest_spare(logic [OBR_NUM_SPARES-1:0] mask);
    logic [1:0] index = '0;
    for (int spare = OBR_NUM_SPARES - 1; spare >= 0; spare--) begin
      if (mask[spare]) index = 2'(spare);
    end
    return index;
  endfunction

  // Fuse record and word
  typedef enum logic [1:0] {
    OBR_KIND_ROW = 2'b01,
    OBR_KIND_IO  = 2'b10
  } obr_spare_kind_e;

  typedef struct packed {
    logic [OBR_ADDR_W-1:0] addr;
    logic                  index;
    logic [OBR_MEM_W-1:0]  mem;
    logic [1:0]            kind;
  } obr_record_t;

  localparam int unsigned OBR_DATA_W = $bits(obr_record_t);
  localparam int unsigned OBR_CHECK_W = 6;
  localparam int unsigned OBR_COMMIT_W = 2;
  localparam int unsigned OBR_FUSE_W = 32;
  localparam int unsigned OBR_FUSE_BIT_W = 5;

  typedef struct packed {
    logic [OBR_COMMIT_W-1:0] commit;
    logic [OBR_CHECK_W-1:0]  check;
    obr_record_t             record;
  } obr_fuse_word_t;

  // Fuse controller operations and results
  typedef enum logic {
    OBR_FUSE_READ    = 1'b0,
    OBR_FUSE_PROGRAM = 1'b1
  } obr_fuse_op_e;

  typedef enum logic [2:0] {
    OBR_FRES_BLANK         = 3'd0,
    OBR_FRES_UNCOMMITTED   = 3'd1,
    OBR_FRES_UNCORRECTABLE = 3'd2,
    OBR_FRES_RECORD        = 3'd3,
    OBR_FRES_OK            = 3'd4,
    OBR_FRES_VERIFY_FAIL   = 3'd5,
    OBR_FRES_NOT_BLANK     = 3'd6,
    OBR_FRES_DENIED        = 3'd7
  } obr_fuse_result_e;

  // Fuse timing in cycles, a zero width acts as one
  typedef struct packed {
    logic [3:0]  retry;
    logic [15:0] pulse;
    logic [7:0]  gap;
    logic [7:0]  hold;
    logic [7:0]  setup;
    logic [7:0]  read;
  } obr_fuse_timing_t;

  localparam obr_fuse_timing_t OBR_FUSE_TIMING_RESET = '{
      retry: 4'd2,
      pulse: 16'd64,
      gap: 8'd4,
      hold: 8'd4,
      setup: 8'd4,
      read: 8'd12
  };

  // Repair chain operations
  typedef enum logic [1:0] {
    OBR_CHAIN_CAPTURE = 2'd0,
    OBR_CHAIN_SHIFT   = 2'd1,
    OBR_CHAIN_UPDATE  = 2'd2
  } obr_chain_op_e;

  localparam int unsigned OBR_MARKER_W = 8;
  localparam logic [OBR_MARKER_W-1:0] OBR_MARKER = 8'hB2;

  // Loader states as seen by software
  typedef enum logic [2:0] {
    OBR_LSTATE_BOOT       = 3'd0,
    OBR_LSTATE_IDLE       = 3'd1,
    OBR_LSTATE_CHAIN_LOAD = 3'd2,
    OBR_LSTATE_PROGRAM    = 3'd3
  } obr_loader_state_e;

  // Interrupt causes, IRQ_STATUS bit order
  localparam int unsigned OBR_IRQ_DONE = 0;
  localparam int unsigned OBR_IRQ_UNREPAIRABLE = 1;
  localparam int unsigned OBR_IRQ_CHAIN = 2;
  localparam int unsigned OBR_IRQ_PROGRAM = 3;
  localparam int unsigned OBR_IRQ_STREAM = 4;
  localparam int unsigned OBR_IRQ_COMMAND = 5;
  localparam int unsigned OBR_NUM_IRQ = 6;

  // Detailed errors, ERR_STATUS bit order
  typedef struct packed {
    logic [5:0] reserved_31_26;
    logic       chain_pass2;
    logic       chain_pass1;
    logic [4:0] reserved_23_19;
    logic       pgm_denied;
    logic       pgm_not_blank;
    logic       pgm_full;
    logic [2:0] reserved_15_13;
    logic       cmd_multi;
    logic       cmd_denied;
    logic       cmd_locked;
    logic       cmd_slot_open;
    logic       cmd_busy;
    logic [3:0] reserved_7_4;
    logic       stream_range;
    logic       stream_no_slot;
    logic       stream_begin_full;
    logic       stream_begin_open;
  } obr_err_t;

  // Software key that arms one PROGRAM command
  localparam logic [31:0] OBR_UNLOCK_KEY = 32'hC0DE_F05E;
  localparam logic [31:0] OBR_ID = 32'h4F42_5231;

endpackage
