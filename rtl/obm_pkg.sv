// Osier-MBIST shared definitions

package obm_pkg;

  // Build limits
  localparam int unsigned OBM_MAX_ARRAYS = 128;
  localparam int unsigned OBM_ADDR_W = 14;
  localparam int unsigned OBM_MAX_WIDTH = 144;
  localparam int unsigned OBM_MIN_WIDTH = 8;
  localparam int unsigned OBM_MIN_DEPTH = 64;
  localparam int unsigned OBM_MAX_DEPTH = 16384;
  localparam int unsigned OBM_NUM_DOMAINS = 8;
  localparam int unsigned OBM_ARRAY_W = $clog2(OBM_MAX_ARRAYS);
  localparam int unsigned OBM_DOMAIN_W = $clog2(OBM_NUM_DOMAINS);

  // Per-array build tables, entries past NUM_ARRAYS unused
  typedef int unsigned obm_table_t[OBM_MAX_ARRAYS];

  localparam obm_table_t OBM_DEFAULT_DEPTH = '{default: 64};
  localparam obm_table_t OBM_DEFAULT_WIDTH = '{default: 8};
  localparam obm_table_t OBM_DEFAULT_DOMAIN = '{default: 0};

  // Find the widest array of a build
  function automatic int unsigned obm_max_width(obm_table_t widths, int unsigned num_arrays);
    int unsigned widest = OBM_MIN_WIDTH;
    for (int unsigned k = 0; k < num_arrays; k++) begin
      if (widths[k] > widest) widest = widths[k];
    end
    return widest;
  endfunction

  // Tree levels for a radix and an array count
  function automatic int unsigned obm_tree_levels(int unsigned num_arrays, int unsigned radix);
    int unsigned levels = 1;
    int unsigned reach = radix;
    while (reach < num_arrays) begin
      reach = reach * radix;
      levels++;
    end
    return levels;
  endfunction

  // Configuration field widths
  localparam int unsigned OBM_FORCE_WAIT_W = 8;
  localparam int unsigned OBM_STALL_W = 16;
  localparam int unsigned OBM_WEIGHT_W = 5;
  localparam int unsigned OBM_CAP_W = 5;
  localparam int unsigned OBM_AGE_W = 8;
  localparam int unsigned OBM_PRESCALE_W = 16;
  localparam int unsigned OBM_PERIOD_W = 32;
  localparam int unsigned OBM_STARVE_W = 8;
  localparam int unsigned OBM_COUNT_W = 32;
  localparam int unsigned OBM_PASS_W = 48;
  localparam int unsigned OBM_STRIDE_W = 20;
  localparam int unsigned OBM_MIN_FORCE_SPACING = 32;

  // Reset values of the configuration
  localparam logic [OBM_FORCE_WAIT_W-1:0] OBM_FORCE_WAIT_RESET = 8'd32;
  localparam logic [OBM_STALL_W-1:0] OBM_STALL_LIMIT_RESET = 16'd4096;
  localparam logic [OBM_CAP_W-1:0] OBM_CAP_RESET = 5'd4;
  localparam logic [OBM_AGE_W-1:0] OBM_AGE_LIMIT_RESET = 8'd255;
  localparam logic [OBM_WEIGHT_W-1:0] OBM_WEIGHT_RESET = 5'd1;
  localparam logic [OBM_STARVE_W-1:0] OBM_STARVE_LIMIT_RESET = 8'd8;

  // Signature identities, in run order
  typedef enum logic [3:0] {
    SIG_S1  = 4'd0,
    SIG_S1B = 4'd1,
    SIG_S2  = 4'd2,
    SIG_S2B = 4'd3,
    SIG_S3  = 4'd4,
    SIG_S4  = 4'd5,
    SIG_S4B = 4'd6,
    SIG_S5  = 4'd7,
    SIG_S5B = 4'd8,
    SIG_S6  = 4'd9
  } obm_sig_e;

  // Compare points, the fail mask bit index
  typedef enum logic [2:0] {
    CMP_S1B_S1 = 3'd0,
    CMP_S2_S1  = 3'd1,
    CMP_S2B_S2 = 3'd2,
    CMP_S3_S2  = 3'd3,
    CMP_S4B_S4 = 3'd4,
    CMP_S5_S4  = 3'd5,
    CMP_S5B_S5 = 3'd6,
    CMP_S6_S5  = 3'd7
  } obm_cmp_e;

  localparam int unsigned OBM_NUM_CMP = 8;
  typedef logic [OBM_NUM_CMP-1:0] obm_fail_mask_t;

  // Tag carried by a test read to its returned data
  typedef struct packed {
    logic     fetch;
    logic     compress;
    logic     last;
    obm_sig_e sig;
  } obm_tag_t;

  // Run mode
  typedef enum logic {
    MODE_BASE     = 1'b0,
    MODE_EXTENDED = 1'b1
  } obm_mode_e;

  // Commands from the controller to the tiles
  typedef enum logic [1:0] {
    CMD_START  = 2'd0,
    CMD_ABORT  = 2'd1,
    CMD_CONFIG = 2'd2
  } obm_cmd_op_e;

  typedef struct packed {
    obm_cmd_op_e                 op;
    logic [OBM_ARRAY_W-1:0]      array;
    obm_mode_e                   mode;
    logic                        force_en;
    logic [OBM_FORCE_WAIT_W-1:0] force_wait;
    logic [OBM_STALL_W-1:0]      stall_limit;
  } obm_cmd_t;

  // Events from the tiles to the controller
  typedef enum logic [1:0] {
    EVT_RESTORING = 2'd0,
    EVT_DONE      = 2'd1,
    EVT_ABORTED   = 2'd2,
    EVT_PARKED    = 2'd3
  } obm_evt_kind_e;

  typedef enum logic [2:0] {
    CAUSE_NONE          = 3'd0,
    CAUSE_MISSION_WRITE = 3'd1,
    CAUSE_SOFT          = 3'd2,
    CAUSE_STALLED       = 3'd3,
    CAUSE_MISSION_RESET = 3'd4,
    CAUSE_BIST_RESET    = 3'd5
  } obm_cause_e;

  typedef struct packed {
    obm_evt_kind_e          kind;
    logic [OBM_ARRAY_W-1:0] array;
    logic                   fail;
    obm_cause_e             cause;
    obm_fail_mask_t         fail_mask;
    obm_cmp_e               first_pair;
  } obm_evt_t;

  // Array state as seen by software
  typedef enum logic [1:0] {
    ASTATE_IDLE      = 2'd0,
    ASTATE_RUNNING   = 2'd1,
    ASTATE_RESTORING = 2'd2,
    ASTATE_PARKED    = 2'd3
  } obm_array_state_e;

  typedef enum logic [1:0] {
    OUTCOME_NONE    = 2'd0,
    OUTCOME_PASS    = 2'd1,
    OUTCOME_FAIL    = 2'd2,
    OUTCOME_ABORTED = 2'd3
  } obm_outcome_e;

  // Per-array status kept by the results unit
  typedef struct packed {
    logic [OBM_DOMAIN_W-1:0] domain;
    logic [7:0]              consec_aborts;
    logic                    starved;
    obm_cmp_e                first_pair;
    obm_fail_mask_t          fail_mask;
    obm_cause_e              cause;
    obm_outcome_e            outcome;
    obm_array_state_e        state;
  } obm_array_status_t;

  // Fail log entry
  typedef struct packed {
    logic [OBM_COUNT_W-1:0]  timestamp;
    obm_fail_mask_t          fail_mask;
    obm_cmp_e                first_pair;
    logic                    aborted;
    logic [OBM_DOMAIN_W-1:0] domain;
    logic [OBM_ARRAY_W-1:0]  array;
  } obm_log_entry_t;

  // Per-domain counters
  typedef enum logic [1:0] {
    COUNT_RUN   = 2'd0,
    COUNT_ABORT = 2'd1,
    COUNT_FAIL  = 2'd2
  } obm_count_e;

  localparam int unsigned OBM_NUM_COUNTS = 3;

  // Scheduler stride for weights 1 to 16, 720720 / w
  function automatic logic [OBM_STRIDE_W-1:0] obm_stride(logic [OBM_WEIGHT_W-1:0] weight);
    unique case (weight)
      5'd2:    return 20'd360360;
      5'd3:    return 20'd240240;
      5'd4:    return 20'd180180;
      5'd5:    return 20'd144144;
      5'd6:    return 20'd120120;
      5'd7:    return 20'd102960;
      5'd8:    return 20'd90090;
      5'd9:    return 20'd80080;
      5'd10:   return 20'd72072;
      5'd11:   return 20'd65520;
      5'd12:   return 20'd60060;
      5'd13:   return 20'd55440;
      5'd14:   return 20'd51480;
      5'd15:   return 20'd48048;
      5'd16:   return 20'd45045;
      default: return 20'd720720;
    endcase
  endfunction

  // APB address map
  localparam int unsigned OBM_APB_ADDR_W = 16;
  localparam int unsigned OBM_PAGE_W = 12;
  localparam logic [31:0] OBM_ID_VALUE = 32'h4F42_4D31;

  localparam logic [11:0] REG_ID = 12'h000;
  localparam logic [11:0] REG_CAPS = 12'h004;
  localparam logic [11:0] REG_CTRL = 12'h008;
  localparam logic [11:0] REG_SLOT_CFG = 12'h00C;
  localparam logic [11:0] REG_STALL_LIMIT = 12'h010;
  localparam logic [11:0] REG_SCHED_CFG = 12'h014;
  localparam logic [11:0] REG_STATUS = 12'h018;
  localparam logic [11:0] REG_TIMESTAMP = 12'h01C;
  localparam logic [11:0] REG_LOG_STATUS = 12'h020;
  localparam logic [11:0] REG_LOG_ENTRY0 = 12'h024;
  localparam logic [11:0] REG_LOG_ENTRY1 = 12'h028;
  localparam logic [11:0] REG_LOG_POP = 12'h02C;
  localparam logic [11:0] REG_ARRAY_EN = 12'h040;
  localparam logic [11:0] REG_ARRAY_DUE = 12'h050;
  localparam logic [11:0] REG_ARRAY_INFLIGHT = 12'h060;
  localparam logic [11:0] REG_ARRAY_STATUS = 12'h800;

  localparam logic [11:0] REG_DCTRL = 12'h000;
  localparam logic [11:0] REG_PERIOD = 12'h004;
  localparam logic [11:0] REG_RUN_COUNT = 12'h008;
  localparam logic [11:0] REG_ABORT_COUNT = 12'h00C;
  localparam logic [11:0] REG_FAIL_COUNT = 12'h010;
  localparam logic [11:0] REG_IRQ_STATUS = 12'h014;
  localparam logic [11:0] REG_IRQ_ENABLE = 12'h018;
  localparam logic [11:0] REG_DSTATUS = 12'h01C;

  // Interrupt status bits of a domain
  localparam int unsigned IRQ_FAIL = 0;
  localparam int unsigned IRQ_STARVED = 1;

endpackage
