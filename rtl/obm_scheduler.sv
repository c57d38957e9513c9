// Run scheduler

module obm_scheduler
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter obm_table_t DOMAIN = OBM_DEFAULT_DOMAIN,
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter int unsigned SETTLE_CYCLES = NUM_ARRAYS + 16
) (
    input logic clk_i,
    input logic rst_ni,

    obm_sched_if.sched cfg,
    obm_evt_if.mon     evt,
    obm_cmd_if.src     cmd
);

  localparam int unsigned ND = OBM_NUM_DOMAINS;
  localparam int unsigned N = NUM_ARRAYS;
  localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1;
  localparam int unsigned SETTLE_W = (SETTLE_CYCLES > 0) ? $clog2(SETTLE_CYCLES + 1) : 1;
  // Hold off the next decision until the minimum pipeline sees the last START
  localparam int unsigned BLANK_CYCLES = 5;

  typedef enum logic [1:0] {
    DEC_IDLE,
    DEC_PICK,
    DEC_ISSUE
  } dec_state_e;

  // Arrays of each domain
  function automatic logic [ND-1:0][N-1:0] domain_masks();
    logic [ND-1:0][N-1:0] masks = '0;
    for (int unsigned a = 0; a < N; a++) begin
      masks[DOMAIN[a][OBM_DOMAIN_W-1:0]][a] = 1'b1;
    end
    return masks;
  endfunction

  localparam logic [ND-1:0][N-1:0] DOM_MASK = domain_masks();

  // Size the domain counts to the largest domain, because a count never exceeds its arrays
  function automatic int unsigned largest_domain();
    int unsigned largest = 1;
    for (int unsigned d = 0; d < ND; d++) begin
      if ($countones(DOM_MASK[d]) > largest) largest = $countones(DOM_MASK[d]);
    end
    return largest;
  endfunction

  localparam int unsigned DOM_COUNT_W = $clog2(largest_domain() + 1);

  // Domains that hold at least one array
  function automatic logic [ND-1:0] used_domains();
    logic [ND-1:0] used;
    for (int unsigned d = 0; d < ND; d++) begin
      used[d] = |DOM_MASK[d];
    end
    return used;
  endfunction

  localparam logic [ND-1:0] DOM_USED = used_domains();

  function automatic logic [OBM_DOMAIN_W-1:0] domain_of(logic [OBM_ARRAY_W-1:0] array);
    logic [OBM_DOMAIN_W-1:0] domain = '0;
    for (int unsigned a = 0; a < N; a++) begin
      if (array == OBM_ARRAY_W'(a)) domain = DOMAIN[a][OBM_DOMAIN_W-1:0];
    end
    return domain;
  endfunction

  // Flat copies of the configuration, also used by the checker
  logic                                              cfg_enable;
  logic       [     OBM_CAP_W-1:0]                   cfg_cap;
  logic       [            ND-1:0]                   cfg_dom_enable;
  logic       [             N-1:0]                   cfg_array_en;

  // Settle window, prescaler and period timers
  logic       [      SETTLE_W-1:0]                   settle_q;
  logic                                              settling;
  logic       [OBM_PRESCALE_W-1:0]                   prescale_q;
  logic                                              tick;
  logic       [            ND-1:0][OBM_PERIOD_W-1:0] timer_q;
  logic       [            ND-1:0]                   expire;
  logic       [             N-1:0]                   expire_set;

  // Events seen at the root
  logic                                              evt_fire;
  logic       [   OBM_ARRAY_W-1:0]                   evt_array;
  logic       [  OBM_DOMAIN_W-1:0]                   evt_domain;
  logic       [             N-1:0]                   evt_hit;
  logic                                              evt_restoring;
  logic                                              evt_terminal;
  logic                                              evt_retry;
  logic                                              evt_inflight;
  logic                                              restore_count;
  logic                                              terminal_count;

  // Array state
  logic       [             N-1:0]                   due_q;
  logic       [             N-1:0]                   inflight_q;
  logic       [             N-1:0]                   available;
  logic       [             N-1:0]                   start_hit;
  logic       [             N-1:0]                   active;
  logic       [             N-1:0]                   active_q;
  logic       [             N-1:0]                   abort_q;
  logic       [             N-1:0]                   abort_hit;
  logic       [               7:0]                   count_q;
  logic       [            ND-1:0][ DOM_COUNT_W-1:0] dom_count_q;
  logic       [            ND-1:0][             7:0] dom_inflight;
  logic       [            ND-1:0]                   eligible;

  // Decision pipeline
  dec_state_e                                        dec_state_q;
  logic       [               2:0]                   blank_q;
  logic       [  OBM_DOMAIN_W-1:0]                   dec_domain_q;
  logic       [             N-1:0]                   gather_q;
  logic       [       INDEX_W-1:0]                   dec_array_q;
  logic       [            ND-1:0][     INDEX_W-1:0] last_array_q;
  logic       [             N-1:0]                   after_last;
  logic                                              after_found;
  logic       [       INDEX_W-1:0]                   after_index;
  logic                                              any_found;
  logic       [       INDEX_W-1:0]                   any_index;
  logic                                              win_valid;
  logic       [  OBM_DOMAIN_W-1:0]                   win_domain;
  logic                                              slot_free;
  logic                                              issue_allowed;
  logic                                              issue_hold;
  logic                                              issue_fire;
  logic       [       INDEX_W-1:0]                   issue_array;
  logic       [  OBM_DOMAIN_W-1:0]                   issue_domain;

  // Commands
  logic                                              abort_any;
  logic       [       INDEX_W-1:0]                   abort_index;
  logic                                              config_wait_q;
  logic                                              cmd_valid_q;
  obm_cmd_t                                          cmd_q;

  // Pass state, read by the checker and the testbench
  logic       [            ND-1:0][  OBM_PASS_W-1:0] pass;
  logic       [    OBM_PASS_W-1:0]                   pass_reference;

  assign cfg_enable     = cfg.enable;
  assign cfg_cap        = cfg.cap;
  assign cfg_dom_enable = cfg.dom_enable;
  assign cfg_array_en   = cfg.array_en;

  // Count down the settle window after reset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(SETTLE_CYCLES);
    end else if (settle_q != '0) begin
      settle_q <= settle_q - 1'b1;
    end
  end

  assign settling = (settle_q != '0);

  // Tick every PRESCALE + 1 cycles
  assign tick = (prescale_q >= cfg.prescale);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      prescale_q <= '0;
    end else if (tick) begin
      prescale_q <= '0;
    end else begin
      prescale_q <= prescale_q + 1'b1;
    end
  end

  // Run period timers while the domain and the block are enabled
  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      expire[d] = cfg_enable && cfg_dom_enable[d] && tick && (timer_q[d] >= cfg.dom_period[d]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timer_q <= '0;
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (!(cfg_enable && cfg_dom_enable[d]) || expire[d]) begin
          timer_q[d] <= '0;
        end else if (tick) begin
          timer_q[d] <= timer_q[d] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int unsigned a = 0; a < N; a++) begin
      expire_set[a] = expire[DOMAIN[a][OBM_DOMAIN_W-1:0]] && cfg_array_en[a];
    end
  end

  // Decode the event taken at the root
  assign evt_fire = evt.valid && evt.ready && ({1'b0, evt.evt.array} < (OBM_ARRAY_W + 1)'(N));
  assign evt_array = evt.evt.array;
  assign evt_domain = domain_of(evt_array);
  assign evt_restoring = evt_fire && (evt.evt.kind == EVT_RESTORING);
  assign evt_terminal = evt_fire && (evt.evt.kind != EVT_RESTORING);
  assign evt_retry     = evt_fire && ((evt.evt.kind == EVT_PARKED) ||
      ((evt.evt.kind == EVT_ABORTED) &&
       ((evt.evt.cause == CAUSE_MISSION_WRITE) || (evt.evt.cause == CAUSE_STALLED))));

  always_comb begin
    evt_hit   = '0;
    start_hit = '0;
    for (int unsigned a = 0; a < N; a++) begin
      evt_hit[a]   = evt_fire && (evt_array == OBM_ARRAY_W'(a));
      start_hit[a] = issue_fire && (issue_array == INDEX_W'(a));
    end
  end

  assign evt_inflight   = |(evt_hit & inflight_q);

  // A RESTORING for an array already in flight is not counted again
  assign restore_count  = evt_restoring && !evt_inflight && !(|(evt_hit & start_hit));
  assign terminal_count = evt_terminal && evt_inflight;

  // Update due and in-flight bits, a set wins over the START clear
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      due_q      <= '0;
      inflight_q <= '0;
    end else begin
      due_q <= (due_q & ~start_hit) | cfg.due_set | expire_set | (evt_hit & {N{evt_retry}});
      inflight_q <= (inflight_q | start_hit | (evt_hit & {N{evt_restoring}})) &
          ~(evt_hit & {N{evt_terminal}});
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      count_q     <= '0;
      dom_count_q <= '0;
    end else begin
      count_q <= count_q + 8'(issue_fire) + 8'(restore_count) - 8'(terminal_count);
      for (int unsigned d = 0; d < ND; d++) begin
        if (DOM_USED[d]) begin
          dom_count_q[d] <= dom_count_q[d]
              + DOM_COUNT_W'(issue_fire && (issue_domain == OBM_DOMAIN_W'(d)))
              + DOM_COUNT_W'(restore_count && (evt_domain == OBM_DOMAIN_W'(d)))
              - DOM_COUNT_W'(terminal_count && (evt_domain == OBM_DOMAIN_W'(d)));
        end
      end
    end
  end

  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      dom_inflight[d] = 8'(dom_count_q[d]);
    end
  end

  // Find domains with a due, enabled array that is not in flight
  assign available = due_q & cfg_array_en & ~inflight_q;

  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      eligible[d] = cfg_enable && cfg_dom_enable[d] && |(available & DOM_MASK[d]);
    end
  end

  obm_sched_select #(
      .COUNT_W(DOM_COUNT_W),
      .USED   (DOM_USED)
  ) u_select (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .weight_i      (cfg.dom_weight),
      .dom_count_i   (dom_count_q),
      .eligible_i    (eligible),
      .age_limit_i   (cfg.age_limit),
      .start_i       (issue_fire),
      .start_domain_i(issue_domain),
      .win_valid_o   (win_valid),
      .win_domain_o  (win_domain),
      .pass_o        (pass),
      .reference_o   (pass_reference)
  );

  // Send one ABORT to every array in flight that loses an enable
  always_comb begin
    for (int unsigned a = 0; a < N; a++) begin
      active[a] = cfg_enable && cfg_dom_enable[DOMAIN[a][OBM_DOMAIN_W-1:0]] && cfg_array_en[a];
    end
  end

  obm_sched_first #(
      .WIDTH(N)
  ) u_abort_first (
      .bits_i (abort_q),
      .found_o(abort_any),
      .index_o(abort_index)
  );

  always_comb begin
    abort_hit = '0;
    for (int unsigned a = 0; a < N; a++) begin
      abort_hit[a] = abort_any && (abort_index == INDEX_W'(a));
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= '0;
      abort_q  <= '0;
    end else begin
      active_q <= active;
      abort_q <= (abort_q | (active_q & ~active & inflight_q)) & ~abort_hit &
          ~(evt_hit & {N{evt_terminal}});
    end
  end

  // Take the winning domain, then pick one of its arrays
  assign slot_free = (count_q < 8'(cfg_cap)) && !settling;

  always_comb begin
    for (int unsigned a = 0; a < N; a++) begin
      after_last[a] = gather_q[a] && (INDEX_W'(a) > last_array_q[dec_domain_q]);
    end
  end

  obm_sched_first #(
      .WIDTH(N)
  ) u_after_first (
      .bits_i (after_last),
      .found_o(after_found),
      .index_o(after_index)
  );

  obm_sched_first #(
      .WIDTH(N)
  ) u_any_first (
      .bits_i (gather_q),
      .found_o(any_found),
      .index_o(any_index)
  );

  // Check every condition again in the issue cycle
  assign issue_array = dec_array_q;
  assign issue_domain = dec_domain_q;
  assign issue_allowed = (dec_state_q == DEC_ISSUE) && cfg_enable &&
      cfg_dom_enable[issue_domain] && cfg_array_en[issue_array] && due_q[issue_array] &&
      !inflight_q[issue_array] && slot_free;
  assign issue_hold = abort_any || config_wait_q || evt_restoring;
  assign issue_fire = issue_allowed && !issue_hold;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      dec_state_q  <= DEC_IDLE;
      blank_q      <= '0;
      dec_domain_q <= '0;
      dec_array_q  <= '0;
      last_array_q <= '0;
    end else begin
      // Hold the next decision while an array leaving flight reaches the minimum trees.
      // A domain whose last array just ended would otherwise lose that decision.
      if (terminal_count) begin
        blank_q <= 3'(BLANK_CYCLES);
      end else if (blank_q != '0) begin
        blank_q <= blank_q - 1'b1;
      end
      unique case (dec_state_q)
        DEC_IDLE: begin
          if (blank_q == '0 && win_valid && slot_free) begin
            dec_domain_q <= win_domain;
            dec_state_q  <= DEC_PICK;
          end
        end
        DEC_PICK: begin
          if (after_found) begin
            dec_array_q <= after_index;
            dec_state_q <= DEC_ISSUE;
          end else if (any_found) begin
            dec_array_q <= any_index;
            dec_state_q <= DEC_ISSUE;
          end else begin
            blank_q     <= 3'(BLANK_CYCLES);
            dec_state_q <= DEC_IDLE;
          end
        end
        DEC_ISSUE: begin
          if (issue_fire) begin
            last_array_q[issue_domain] <= issue_array;
          end
          if (issue_fire || !issue_allowed) begin
            blank_q     <= 3'(BLANK_CYCLES);
            dec_state_q <= DEC_IDLE;
          end
        end
        default: begin
          dec_state_q <= DEC_IDLE;
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (dec_state_q == DEC_IDLE) begin
      gather_q <= available & DOM_MASK[win_domain];
    end
  end

  // Send the CONFIG a cycle after the request, so it carries the values written with it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      config_wait_q <= 1'b0;
    end else if (cfg.config_send) begin
      config_wait_q <= 1'b1;
    end else if (!abort_any) begin
      config_wait_q <= 1'b0;
    end
  end

  // Send ABORT first, then CONFIG, then START
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_q       <= '0;
    end else begin
      cmd_valid_q <= abort_any || config_wait_q || issue_fire;
      cmd_q       <= '0;
      if (abort_any) begin
        cmd_q.op    <= CMD_ABORT;
        cmd_q.array <= OBM_ARRAY_W'(abort_index);
      end else if (config_wait_q) begin
        cmd_q.op          <= CMD_CONFIG;
        cmd_q.force_en    <= cfg.force_en && FORCED_SLOT_EN;
        cmd_q.force_wait  <= cfg.force_wait;
        cmd_q.stall_limit <= cfg.stall_limit;
      end else if (issue_fire) begin
        cmd_q.op    <= CMD_START;
        cmd_q.array <= OBM_ARRAY_W'(issue_array);
        cmd_q.mode  <= obm_mode_e'(cfg.dom_extended[issue_domain] && EXTENDED_EN);
      end
    end
  end

  assign cmd.valid          = cmd_valid_q;
  assign cmd.cmd            = cmd_q;

  // Report status
  assign cfg.due            = due_q;
  assign cfg.inflight       = inflight_q;
  assign cfg.inflight_count = count_q;
  assign cfg.dom_inflight   = dom_inflight;
  assign cfg.settling       = settling;

endmodule
