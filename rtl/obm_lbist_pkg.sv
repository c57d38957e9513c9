// Logic BIST block shared definitions

package obm_lbist_pkg;
  import obm_lbist_taps_pkg::*;

  // Build limits
  localparam int unsigned OBL_MAX_CHAINS = 512;
  localparam int unsigned OBL_MAX_SHIFT = 4096;
  localparam int unsigned OBL_MAX_W = 128;
  localparam int unsigned OBL_MAX_INPUTS = 16;
  localparam int unsigned OBL_MAX_SIGS = 16;
  localparam int unsigned OBL_MAX_PATTERNS = 1 << 24;
  localparam int unsigned OBL_APB_ADDR_W = 12;
  localparam int unsigned OBL_WORD_W = 32;
  localparam int unsigned OBL_COUNT_W = 32;

  // Configuration field widths
  localparam int unsigned OBL_SHIFT_W = 13;
  localparam int unsigned OBL_PATTERN_W = 25;
  localparam int unsigned OBL_SIG_IDX_W = 5;
  localparam int unsigned OBL_NUM_IRQ = 7;

  // Stream header: marker, reserved bits that must be zero, mask flag, pattern number
  localparam logic [7:0] OBL_HDR_MARKER = 8'hB1;
  localparam int unsigned OBL_HDR_MASK_BIT = 16;

  // Session phases, as STATUS.PHASE
  typedef enum logic [2:0] {
    OBL_PHASE_IDLE    = 3'd0,
    OBL_PHASE_CHECK   = 3'd1,
    OBL_PHASE_REQUEST = 3'd2,
    OBL_PHASE_SETTLE  = 3'd3,
    OBL_PHASE_LOOP    = 3'd4,
    OBL_PHASE_STOP    = 3'd5,
    OBL_PHASE_RESET   = 3'd6,
    OBL_PHASE_RELEASE = 3'd7
  } obl_phase_e;

  // Session results, as STATUS.RESULT; result r sets IRQ_STATUS bit r-1
  typedef enum logic [2:0] {
    OBL_RESULT_NONE         = 3'd0,
    OBL_RESULT_PASSED       = 3'd1,
    OBL_RESULT_FAILED       = 3'd2,
    OBL_RESULT_ABORTED      = 3'd3,
    OBL_RESULT_CONFIG_ERROR = 3'd4,
    OBL_RESULT_ACK_TIMEOUT  = 3'd5,
    OBL_RESULT_ACK_LOST     = 3'd6,
    OBL_RESULT_STREAM_ERROR = 3'd7
  } obl_result_e;

  // Session configuration, the registers CFG to STREAM_TIMEOUT
  typedef struct packed {
    logic                     mode;
    logic                     stop_on_fail;
    logic [2:0]               capture;
    logic [3:0]               dead_pre;
    logic [3:0]               dead_post;
    logic [4:0]               shift_div;
    logic [3:0]               init_steps;
    logic [OBL_SHIFT_W-1:0]   shift_len;
    logic [OBL_PATTERN_W-1:0] patterns;
    logic [OBL_PATTERN_W-1:0] interval;
    logic [7:0]               settle;
    logic [7:0]               reset_cycles;
    logic [15:0]              ack_timeout;
    logic [15:0]              stream_timeout;
  } obl_cfg_t;

  localparam obl_cfg_t OBL_DEFAULT_CFG = '{
      mode: 1'b0,
      stop_on_fail: 1'b0,
      capture: 3'd1,
      dead_pre: 4'd2,
      dead_post: 4'd2,
      shift_div: 5'd1,
      init_steps: 4'd0,
      shift_len: OBL_SHIFT_W'(64),
      patterns: OBL_PATTERN_W'(256),
      interval: OBL_PATTERN_W'(64),
      settle: 8'd8,
      reset_cycles: 8'd8,
      ack_timeout: 16'd1024,
      stream_timeout: 16'd1024
  };

  localparam logic [OBL_MAX_W-1:0] OBL_DEFAULT_SEED = 128'h9E3779B97F4A7C15F39CC0605CEDC835;
  typedef logic [OBL_MAX_SIGS-1:0][OBL_MAX_W-1:0] obl_sig_table_t;
  localparam obl_sig_table_t OBL_DEFAULT_SIGS = '0;
  localparam logic [OBL_MAX_CHAINS-1:0] OBL_DEFAULT_MASK = '0;

  // Register byte offsets
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_ID = 12'h000;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CAPS0 = 12'h004;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CAPS1 = 12'h008;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CTRL = 12'h00C;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_STATUS = 12'h010;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CFG = 12'h014;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_SHIFT_LEN = 12'h018;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_PATTERNS = 12'h01C;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_INTERVAL = 12'h020;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_TIMING = 12'h024;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_STREAM_TIMEOUT = 12'h028;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_IRQ_STATUS = 12'h02C;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_IRQ_ENABLE = 12'h030;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_APPLIED = 12'h034;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CYCLES = 12'h038;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_CHECKPOINTS = 12'h03C;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_SESSIONS = 12'h040;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_FAILS = 12'h044;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_ABORTS = 12'h048;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_SEED = 12'h050;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_FAIL_SIG = 12'h060;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_MASK = 12'h080;
  localparam logic [OBL_APB_ADDR_W-1:0] OBL_REG_EXP_SIG = 12'h100;
  localparam logic [31:0] OBL_ID = 32'h4F424C31;

  // Ring and MISR polynomial of an allowed width, bit i the x^i coefficient, x^W left out
  function automatic logic [OBL_MAX_W-1:0] obl_poly(int unsigned width);
    case (width)
      32: return OBL_POLY_32;
      64: return OBL_POLY_64;
      96: return OBL_POLY_96;
      default: return OBL_POLY_128;
    endcase
  endfunction

  // Ring tap k (0 to 2) of the phase-shifter output of a chain
  function automatic int unsigned obl_tap(int unsigned width, int unsigned chain, int unsigned k);
    case (width)
      32: return int'(OBL_TAPS_32[chain][k]);
      64: return int'(OBL_TAPS_64[chain][k]);
      96: return int'(OBL_TAPS_96[chain][k]);
      default: return int'(OBL_TAPS_128[chain][k]);
    endcase
  endfunction

  // Ring position of injector j
  function automatic int unsigned obl_injector(int unsigned width, int unsigned inputs,
                                               int unsigned j);
    return (j * width) / inputs;
  endfunction

  // 32-bit words that hold a number of bits
  function automatic int unsigned obl_words(int unsigned bits);
    return (bits + OBL_WORD_W - 1) / OBL_WORD_W;
  endfunction

  function automatic int unsigned obl_log2(int unsigned value);
    int unsigned bits = 0;
    while ((1 << bits) < value) bits++;
    return bits;
  endfunction

  // Data FIFO depth in words: the mask words of a record plus four
  function automatic int unsigned obl_fifo_depth(int unsigned num_chains);
    return obl_words(num_chains) + 4;
  endfunction

  // Allowed ring and MISR widths
  function automatic bit obl_width_ok(int unsigned width);
    return width == 32 || width == 64 || width == 96 || width == 128;
  endfunction

endpackage
