// Results unit

module obm_results
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter obm_table_t DOMAIN = OBM_DEFAULT_DOMAIN,
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter int unsigned FAIL_LOG_DEPTH = 16
) (
    input logic          clk_i,
    input logic          rst_ni,
          obm_evt_if.mon evt,
          obm_cmd_if.dst cmd,
          obm_res_if.res res
);

  localparam int unsigned ND = OBM_NUM_DOMAINS;
  localparam int unsigned CONSEC_W = 8;
  localparam int unsigned LOG_COUNT_W = 5;

  typedef logic [OBM_MAX_ARRAYS-1:0][OBM_DOMAIN_W-1:0] domain_map_t;

  // Build the array to domain lookup
  function automatic domain_map_t build_domain_map(obm_table_t table_in);
    domain_map_t map = '0;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      map[k] = OBM_DOMAIN_W'(table_in[k]);
    end
    return map;
  endfunction

  localparam domain_map_t DOMAIN_OF = build_domain_map(DOMAIN);

  if (NUM_ARRAYS < 1 || NUM_ARRAYS > OBM_MAX_ARRAYS) begin : g_bad_arrays
    $error("obm_results: NUM_ARRAYS out of range");
  end
  if (FAIL_LOG_EN && (FAIL_LOG_DEPTH < 1 || FAIL_LOG_DEPTH > 31)) begin : g_bad_depth
    $error("obm_results: FAIL_LOG_DEPTH must be 1 to 31");
  end

  // Count cycles since bist reset release
  logic [OBM_COUNT_W-1:0] timestamp_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timestamp_q <= '0;
    end else begin
      timestamp_q <= timestamp_q + 1'b1;
    end
  end

  assign res.timestamp = timestamp_q;

  // Register the accepted event and the start command
  logic                             evt_valid_q;
  obm_evt_kind_e                    evt_kind_q;
  logic           [OBM_ARRAY_W-1:0] evt_array_q;
  obm_cause_e                       evt_cause_q;
  obm_fail_mask_t                   evt_mask_q;
  obm_cmp_e                         evt_pair_q;
  logic                             start_valid_q;
  logic           [OBM_ARRAY_W-1:0] start_array_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_valid_q   <= 1'b0;
      evt_kind_q    <= EVT_RESTORING;
      evt_array_q   <= '0;
      evt_cause_q   <= CAUSE_NONE;
      evt_mask_q    <= '0;
      evt_pair_q    <= CMP_S1B_S1;
      start_valid_q <= 1'b0;
      start_array_q <= '0;
    end else begin
      evt_valid_q   <= evt.valid && evt.ready;
      start_valid_q <= cmd.valid && (cmd.cmd.op == CMD_START);
      if (evt.valid && evt.ready) begin
        evt_kind_q  <= evt.evt.kind;
        evt_array_q <= evt.evt.array;
        evt_cause_q <= evt.evt.cause;
        evt_mask_q  <= evt.evt.fail_mask;
        evt_pair_q  <= evt.evt.first_pair;
      end
      if (cmd.valid) begin
        start_array_q <= cmd.cmd.array;
      end
    end
  end

  // Classify the event
  logic                    evt_in_range;
  logic                    evt_done;
  logic                    evt_aborted;
  logic                    evt_parked;
  logic                    evt_bist_reset;
  logic                    evt_counts_abort;
  logic                    evt_failed;
  logic [OBM_DOMAIN_W-1:0] evt_domain;

  assign evt_in_range = evt_valid_q && (32'(evt_array_q) < NUM_ARRAYS);
  assign evt_done = evt_in_range && (evt_kind_q == EVT_DONE);
  assign evt_aborted = evt_in_range && (evt_kind_q == EVT_ABORTED);
  assign evt_parked = evt_in_range && (evt_kind_q == EVT_PARKED);
  assign evt_bist_reset = evt_aborted && (evt_cause_q == CAUSE_BIST_RESET);
  assign evt_counts_abort = (evt_aborted && !evt_bist_reset) || evt_parked;
  assign evt_failed = (evt_done || evt_aborted || evt_parked) && (evt_mask_q != '0);
  assign evt_domain = DOMAIN_OF[evt_array_q];

  // Hold the per-array status
  obm_array_state_e                    state_q         [NUM_ARRAYS];
  obm_outcome_e                        outcome_q       [NUM_ARRAYS];
  obm_cause_e                          cause_q         [NUM_ARRAYS];
  obm_fail_mask_t                      fail_mask_q     [NUM_ARRAYS];
  obm_cmp_e                            first_pair_q    [NUM_ARRAYS];
  logic                                starved_q       [NUM_ARRAYS];
  logic             [    CONSEC_W-1:0] consec_q        [NUM_ARRAYS];

  // Compute the next abort streak of the event's array
  logic             [    CONSEC_W-1:0] consec_old;
  logic             [    CONSEC_W-1:0] consec_next;
  logic                                starved_old;
  logic                                starved_next;
  logic             [OBM_STARVE_W-1:0] starve_limit;
  logic                                reaches_limit;
  logic                                becomes_starved;

  always_comb begin
    consec_old  = '0;
    starved_old = 1'b0;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      if (32'(evt_array_q) == k) begin
        consec_old  = consec_q[k];
        starved_old = starved_q[k];
      end
    end
  end

  assign starve_limit = res.starve_limit[evt_domain];

  always_comb begin
    consec_next = consec_old;
    if (evt_done) begin
      consec_next = '0;
    end else if (evt_counts_abort && (consec_old != '1)) begin
      consec_next = consec_old + 1'b1;
    end
  end

  assign reaches_limit = (starve_limit != '0) && (consec_next >= starve_limit);

  always_comb begin
    starved_next = starved_old;
    if (evt_done) begin
      starved_next = 1'b0;
    end else if (evt_parked) begin
      starved_next = 1'b1;
    end else if (evt_counts_abort && reaches_limit) begin
      starved_next = 1'b1;
    end
  end

  assign becomes_starved = evt_counts_abort && starved_next && !starved_old;

  // Update the array status
  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_array
    logic evt_hit;
    logic start_hit;

    assign evt_hit   = evt_in_range && (32'(evt_array_q) == k);
    assign start_hit = start_valid_q && (32'(start_array_q) == k);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        state_q[k]      <= ASTATE_IDLE;
        outcome_q[k]    <= OUTCOME_NONE;
        cause_q[k]      <= CAUSE_NONE;
        fail_mask_q[k]  <= '0;
        first_pair_q[k] <= CMP_S1B_S1;
        starved_q[k]    <= 1'b0;
        consec_q[k]     <= '0;
      end else begin
        if (evt_hit) begin
          unique case (evt_kind_q)
            EVT_RESTORING: state_q[k] <= ASTATE_RESTORING;
            EVT_PARKED:    state_q[k] <= ASTATE_PARKED;
            default:       state_q[k] <= ASTATE_IDLE;
          endcase
          if (evt_kind_q != EVT_RESTORING) begin
            fail_mask_q[k]  <= evt_mask_q;
            first_pair_q[k] <= evt_pair_q;
            starved_q[k]    <= starved_next;
            consec_q[k]     <= consec_next;
          end
          if (evt_kind_q == EVT_DONE) begin
            outcome_q[k] <= (evt_mask_q != '0) ? OUTCOME_FAIL : OUTCOME_PASS;
          end
          if ((evt_kind_q == EVT_ABORTED) || (evt_kind_q == EVT_PARKED)) begin
            outcome_q[k] <= OUTCOME_ABORTED;
            cause_q[k]   <= evt_cause_q;
          end
        end
        if (start_hit) begin
          state_q[k] <= ASTATE_RUNNING;
        end
      end
    end

    assign res.array_status[k] = '{
            domain: DOMAIN_OF[k],
            consec_aborts: consec_q[k],
            starved: starved_q[k],
            first_pair: first_pair_q[k],
            fail_mask: fail_mask_q[k],
            cause: cause_q[k],
            outcome: outcome_q[k],
            state: state_q[k]
        };
  end

  // Count runs, aborts and fails per domain
  logic [OBM_NUM_COUNTS-1:0] count_inc;

  assign count_inc[COUNT_RUN]   = evt_done;
  assign count_inc[COUNT_ABORT] = evt_aborted || evt_parked;
  assign count_inc[COUNT_FAIL]  = evt_failed;

  for (genvar d = 0; d < ND; d++) begin : g_domain
    logic domain_hit;

    assign domain_hit = (evt_domain == OBM_DOMAIN_W'(d));

    for (genvar c = 0; c < OBM_NUM_COUNTS; c++) begin : g_count
      logic                   inc;
      logic [OBM_COUNT_W-1:0] count_q;

      assign inc = domain_hit && count_inc[c];

      // Clear wins over the old value, a same-cycle increment survives
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (res.count_clear[d][c]) begin
          count_q <= OBM_COUNT_W'(inc);
        end else if (inc && (count_q != '1)) begin
          count_q <= count_q + 1'b1;
        end
      end

      assign res.count[d][c] = count_q;
    end

    // Set interrupt status, a set wins over a clear
    logic [1:0] irq_set;
    logic [1:0] irq_q;

    assign irq_set[IRQ_FAIL] = domain_hit && evt_failed;
    assign irq_set[IRQ_STARVED] = domain_hit && becomes_starved;

    for (genvar b = 0; b < 2; b++) begin : g_irq
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          irq_q[b] <= 1'b0;
        end else if (irq_set[b]) begin
          irq_q[b] <= 1'b1;
        end else if (res.irq_clear[d][b]) begin
          irq_q[b] <= 1'b0;
        end
      end
    end

    assign res.irq_status[d] = irq_q;
  end

  // Fail log
  logic                             log_empty;
  logic           [LOG_COUNT_W-1:0] log_count;
  logic                             log_overflow;
  obm_log_entry_t                   log_head;

  if (FAIL_LOG_EN) begin : g_log
    localparam int unsigned COUNT_W = $clog2(FAIL_LOG_DEPTH + 1);

    logic           [OBM_COUNT_W-1:0] evt_time_q;
    obm_log_entry_t                   entry;
    logic           [    COUNT_W-1:0] count;

    // Stamp the event with its arrival cycle at the root
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        evt_time_q <= '0;
      end else if (evt.valid && evt.ready) begin
        evt_time_q <= timestamp_q;
      end
    end

    assign entry = '{
            timestamp: evt_time_q,
            fail_mask: evt_mask_q,
            first_pair: evt_pair_q,
            aborted: (evt_kind_q != EVT_DONE),
            domain: evt_domain,
            array: evt_array_q
        };

    obm_fail_log #(
        .DEPTH(FAIL_LOG_DEPTH)
    ) u_fail_log (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .push_i          (evt_failed),
        .entry_i         (entry),
        .pop_i           (res.log_pop),
        .overflow_clear_i(res.overflow_clear),
        .head_o          (log_head),
        .empty_o         (log_empty),
        .count_o         (count),
        .overflow_o      (log_overflow)
    );

    assign log_count = LOG_COUNT_W'(count);
  end else begin : g_no_log
    assign log_head = '0;
    assign log_empty = 1'b1;
    assign log_count = '0;
    assign log_overflow = 1'b0;
  end

  // Show the head only while the log holds an entry
  assign res.log_count = log_count;
  assign res.log_overflow = log_overflow;
  assign res.log_valid = !log_empty;
  assign res.log_head = log_empty ? '0 : log_head;

endmodule
