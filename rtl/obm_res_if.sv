// Results unit to register file: status, counters, fail log and their clears

interface obm_res_if #(
    parameter int unsigned NUM_ARRAYS = 4
);
  import obm_pkg::*;

  localparam int unsigned ND = OBM_NUM_DOMAINS;

  // Status and counters
  obm_array_status_t [NUM_ARRAYS-1:0]                     array_status;
  logic [ND-1:0][OBM_NUM_COUNTS-1:0][OBM_COUNT_W-1:0]     count;
  logic [ND-1:0][1:0]                                     irq_status;
  logic [OBM_COUNT_W-1:0]                                 timestamp;

  // Fail log head
  logic [4:0]                                             log_count;
  logic                                                   log_overflow;
  logic                                                   log_valid;
  obm_log_entry_t                                         log_head;

  // Software strobes, one cycle each
  logic [ND-1:0][OBM_NUM_COUNTS-1:0]                      count_clear;
  logic [ND-1:0][1:0]                                     irq_clear;
  logic                                                   overflow_clear;
  logic                                                   log_pop;

  // Configuration used by the results unit
  logic [ND-1:0][OBM_STARVE_W-1:0]                        starve_limit;

  modport res(
      output array_status,
      output count,
      output irq_status,
      output timestamp,
      output log_count,
      output log_overflow,
      output log_valid,
      output log_head,
      input count_clear,
      input irq_clear,
      input overflow_clear,
      input log_pop,
      input starve_limit
  );

  modport regs(
      input array_status,
      input count,
      input irq_status,
      input timestamp,
      input log_count,
      input log_overflow,
      input log_valid,
      input log_head,
      output count_clear,
      output irq_clear,
      output overflow_clear,
      output log_pop,
      output starve_limit
  );
endinterface
