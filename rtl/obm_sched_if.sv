// Register file to scheduler: configuration, requests and status

interface obm_sched_if #(
    parameter int unsigned NUM_ARRAYS = 4
);
  import obm_pkg::*;

  localparam int unsigned ND = OBM_NUM_DOMAINS;

  // Global configuration
  logic                        enable;
  logic [OBM_CAP_W-1:0]        cap;
  logic [OBM_AGE_W-1:0]        age_limit;
  logic [OBM_PRESCALE_W-1:0]   prescale;

  // Tile configuration, sent down as CONFIG on config_send
  logic                        force_en;
  logic [OBM_FORCE_WAIT_W-1:0] force_wait;
  logic [OBM_STALL_W-1:0]      stall_limit;
  logic                        config_send;

  // Domain configuration
  logic [ND-1:0]                   dom_enable;
  logic [ND-1:0]                   dom_extended;
  logic [ND-1:0][OBM_WEIGHT_W-1:0] dom_weight;
  logic [ND-1:0][OBM_PERIOD_W-1:0] dom_period;

  // Array enables and software due requests
  logic [NUM_ARRAYS-1:0]           array_en;
  logic [NUM_ARRAYS-1:0]           due_set;

  // Status
  logic [NUM_ARRAYS-1:0]           due;
  logic [NUM_ARRAYS-1:0]           inflight;
  logic [7:0]                      inflight_count;
  logic [ND-1:0][7:0]              dom_inflight;
  logic                            settling;

  modport regs(
      output enable,
      output cap,
      output age_limit,
      output prescale,
      output force_en,
      output force_wait,
      output stall_limit,
      output config_send,
      output dom_enable,
      output dom_extended,
      output dom_weight,
      output dom_period,
      output array_en,
      output due_set,
      input due,
      input inflight,
      input inflight_count,
      input dom_inflight,
      input settling
  );

  modport sched(
      input enable,
      input cap,
      input age_limit,
      input prescale,
      input force_en,
      input force_wait,
      input stall_limit,
      input config_send,
      input dom_enable,
      input dom_extended,
      input dom_weight,
      input dom_period,
      input array_en,
      input due_set,
      output due,
      output inflight,
      output inflight_count,
      output dom_inflight,
      output settling
  );
endinterface
