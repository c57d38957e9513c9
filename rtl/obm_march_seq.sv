// TRSMarch local sequencer

module obm_march_seq
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter bit EXTENDED_EN = 1,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic rst_ni,
    obm_test_if.seq test,
    obm_map_if.seq map,
    obm_sig_if.seq sig,
    obm_leaf_if.seq leaf,
    obm_tile_cfg_if.seq cfg
);

  localparam logic [AW-1:0] FIRST_ADDR = '0;
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);

  typedef enum logic [2:0] {
    ST_INIT   = 3'd0,
    ST_IDLE   = 3'd1,
    ST_RUN    = 3'd2,
    ST_LAST   = 3'd3,
    ST_HALT   = 3'd4,
    ST_REORG  = 3'd5,
    ST_REPORT = 3'd6
  } state_e;

  typedef enum logic [3:0] {
    EL_M1_SCAN1 = 4'd0,
    EL_M1_SCAN2 = 4'd1,
    EL_M2_SCAN1 = 4'd2,
    EL_M2_SCAN2 = 4'd3,
    EL_M3       = 4'd4,
    EL_M4_SCAN1 = 4'd5,
    EL_M4_SCAN2 = 4'd6,
    EL_M5_SCAN1 = 4'd7,
    EL_M5_SCAN2 = 4'd8,
    EL_M6       = 4'd9
  } elem_e;

  typedef enum logic [2:0] {
    PH_READ  = 3'd0,
    PH_EXTRA = 3'd1,
    PH_FETCH = 3'd2,
    PH_GAP   = 3'd3,
    PH_WRITE = 3'd4
  } phase_e;

  typedef enum logic [1:0] {
    RP_FETCH = 2'd0,
    RP_GAP   = 2'd1,
    RP_WRITE = 2'd2
  } reorg_phase_e;

  // March position: element, operation within the word, word
  typedef struct packed {
    logic          finished;
    elem_e         elem;
    phase_e        phase;
    logic [AW-1:0] addr;
  } pos_t;

  // Operation as offered to the wrapper
  typedef struct packed {
    logic          valid;
    logic          gap;
    logic          final_read;
    logic          write;
    logic          down;
    logic [AW-1:0] addr;
    obm_tag_t      tag;
  } op_t;

  localparam pos_t FIRST_POS = '{
      finished: 1'b0,
      elem: EL_M1_SCAN1,
      phase: PH_READ,
      addr: FIRST_ADDR
  };

  // Element attributes
  function automatic logic elem_down(elem_e elem);
    return elem >= EL_M4_SCAN1;
  endfunction

  function automatic logic elem_scan2(elem_e elem);
    return (elem == EL_M1_SCAN2) || (elem == EL_M2_SCAN2) || (elem == EL_M4_SCAN2) ||
        (elem == EL_M5_SCAN2);
  endfunction

  function automatic phase_e first_phase(elem_e elem, logic extended);
    phase_e result;
    if (!elem_scan2(elem)) begin
      result = PH_READ;
    end else begin
      result = extended ? PH_EXTRA : PH_FETCH;
    end
    return result;
  endfunction

  function automatic obm_sig_e elem_sig(elem_e elem);
    obm_sig_e result;
    unique case (elem)
      EL_M1_SCAN1: result = SIG_S1;
      EL_M1_SCAN2: result = SIG_S1B;
      EL_M2_SCAN1: result = SIG_S2;
      EL_M2_SCAN2: result = SIG_S2B;
      EL_M3:       result = SIG_S3;
      EL_M4_SCAN1: result = SIG_S4;
      EL_M4_SCAN2: result = SIG_S4B;
      EL_M5_SCAN1: result = SIG_S5;
      EL_M5_SCAN2: result = SIG_S5B;
      default:     result = SIG_S6;
    endcase
    return result;
  endfunction

  function automatic logic at_end(elem_e elem, logic [AW-1:0] word_addr);
    return elem_down(elem) ? (word_addr == FIRST_ADDR) : (word_addr == LAST_ADDR);
  endfunction

  // Step to the position after pos
  function automatic pos_t pos_step(pos_t pos, logic extended);
    pos_t  next;
    elem_e elem_next;
    next = pos;
    elem_next = elem_e'(pos.elem + 4'd1);
    unique case (pos.phase)
      PH_EXTRA: next.phase = PH_FETCH;
      PH_FETCH: next.phase = PH_GAP;
      PH_GAP:   next.phase = PH_WRITE;
      default: begin
        if (!at_end(pos.elem, pos.addr)) begin
          next.addr  = elem_down(pos.elem) ? pos.addr - AW'(1) : pos.addr + AW'(1);
          next.phase = first_phase(pos.elem, extended);
        end else if (pos.elem == EL_M6) begin
          next.finished = 1'b1;
        end else begin
          next.elem  = elem_next;
          next.addr  = elem_down(elem_next) ? LAST_ADDR : FIRST_ADDR;
          next.phase = first_phase(elem_next, extended);
        end
      end
    endcase
    return next;
  endfunction

  // Operation of a position
  function automatic op_t op_of(pos_t pos);
    op_t op;
    op.valid = !pos.finished && (pos.phase != PH_GAP);
    op.gap = !pos.finished && (pos.phase == PH_GAP);
    op.final_read = !pos.finished && (pos.elem == EL_M6) && at_end(pos.elem, pos.addr);
    op.write = (pos.phase == PH_WRITE);
    op.down = elem_down(pos.elem);
    op.addr = pos.addr;
    op.tag.fetch = (pos.phase == PH_FETCH);
    op.tag.compress = (pos.phase == PH_READ) || (pos.phase == PH_EXTRA);
    op.tag.last = op.tag.compress && at_end(pos.elem, pos.addr);
    op.tag.sig = elem_sig(pos.elem);
    return op;
  endfunction

  state_e state_q;
  state_e state_d;
  reorg_phase_e reorg_phase_q;
  reorg_phase_e reorg_phase_d;
  pos_t next_pos_q;
  op_t cur_op_q;
  logic extended_q;
  logic extended_d;
  logic start_wait_q;
  logic start_wait_d;
  logic run_begun_q;
  logic run_begun_d;
  logic active_q;
  obm_evt_kind_e report_kind_q;
  obm_evt_kind_e report_kind_d;
  obm_cause_e cause_q;
  obm_cause_e cause_d;
  logic halt_q;
  logic halt_d;
  logic sig_start_q;
  logic [AW-1:0] fetch_addr_q;
  logic fetch_down_q;
  logic [OBM_STALL_W-1:0] stall_left_q;
  logic evt_valid_q;
  obm_evt_t evt_q;

  logic req_valid;
  logic waiting;
  logic stall_now;
  logic advance;
  logic begin_run;
  logic run_extended;
  logic abort_run;
  obm_cause_e abort_cause;
  logic evt_free;
  logic report_load;
  logic restoring_load;
  obm_evt_t report_evt;

  // Test port
  always_comb begin
    req_valid = 1'b0;
    test.req_write = 1'b0;
    test.req_addr = cur_op_q.addr;
    test.req_down = cur_op_q.down;
    test.req_tag = cur_op_q.tag;
    unique case (state_q)
      ST_RUN: begin
        req_valid = cur_op_q.valid;
        test.req_write = cur_op_q.write;
      end
      ST_REORG: begin
        test.req_tag = '{fetch: 1'b1, compress: 1'b0, last: 1'b0, sig: SIG_S1};
        // Fetch straight at the map edge, so that a waiting fetch follows an edge write
        if (reorg_phase_q == RP_FETCH) begin
          req_valid = map.dirty;
          test.req_addr = map.edge_addr;
          test.req_down = map.edge_down;
        end else begin
          req_valid = (reorg_phase_q == RP_WRITE);
          test.req_write = 1'b1;
          test.req_addr = fetch_addr_q;
          test.req_down = fetch_down_q;
          test.req_tag.fetch = 1'b0;
        end
      end
      default: ;
    endcase
  end

  assign test.req_valid = req_valid;

  // Map and signature control
  assign map.reorg = (state_q == ST_REORG);
  assign map.drop = halt_q || (state_q == ST_INIT);
  assign sig.start = sig_start_q;
  assign sig.stop = halt_q;

  // Stall watchdog
  assign waiting = req_valid && !test.grant;
  assign stall_now = waiting && (stall_left_q == OBM_STALL_W'(1));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stall_left_q <= '0;
    end else if (!waiting) begin
      stall_left_q <= cfg.stall_limit;
    end else if (stall_left_q != '0) begin
      stall_left_q <= stall_left_q - OBM_STALL_W'(1);
    end
  end

  // Run abort causes in priority order. A mission write counts only once the run has issued,
  // while ABORT and the watchdog act from START so that a run never granted can still end.
  always_comb begin
    abort_run   = 1'b1;
    abort_cause = CAUSE_STALLED;
    if (active_q && map.mw_accept) begin
      abort_cause = CAUSE_MISSION_WRITE;
    end else if (leaf.abort) begin
      abort_cause = CAUSE_SOFT;
    end else if (!stall_now) begin
      abort_run = 1'b0;
    end
  end

  // Event register
  assign evt_free = !evt_valid_q || leaf.evt_ready;

  always_comb begin
    report_evt = '0;
    report_evt.kind = report_kind_q;
    report_evt.cause = (report_kind_q == EVT_DONE) ? CAUSE_NONE : cause_q;
    if (run_begun_q) begin
      report_evt.fail_mask = sig.fail_mask;
      report_evt.first_pair = sig.first_pair;
      report_evt.fail = |sig.fail_mask;
    end
  end

  assign report_load = (state_q == ST_REPORT) && evt_free &&
      !((report_kind_q == EVT_DONE) && sig.busy);
  assign restoring_load = (state_q == ST_INIT) && map.dirty && !map.m_rst;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      evt_valid_q <= 1'b0;
      evt_q <= '0;
    end else if (restoring_load) begin
      evt_valid_q <= 1'b1;
      evt_q <= '0;
      evt_q.kind <= EVT_RESTORING;
      evt_q.cause <= CAUSE_BIST_RESET;
    end else if (report_load) begin
      evt_valid_q <= 1'b1;
      evt_q <= report_evt;
    end else if (leaf.evt_ready) begin
      evt_valid_q <= 1'b0;
    end
  end

  assign leaf.evt_valid = evt_valid_q;
  assign leaf.evt = evt_q;

  // Control state
  always_comb begin
    state_d = state_q;
    reorg_phase_d = reorg_phase_q;
    extended_d = extended_q;
    start_wait_d = start_wait_q;
    run_begun_d = run_begun_q;
    report_kind_d = report_kind_q;
    cause_d = cause_q;
    halt_d = 1'b0;
    begin_run = 1'b0;
    run_extended = extended_q;

    unique case (state_q)
      ST_INIT: begin
        if (restoring_load) begin
          state_d = ST_REORG;
          reorg_phase_d = RP_FETCH;
          report_kind_d = EVT_ABORTED;
          cause_d = CAUSE_BIST_RESET;
          run_begun_d = 1'b0;
        end else begin
          state_d = ST_IDLE;
        end
      end

      ST_IDLE: begin
        if (leaf.start) begin
          run_begun_d = 1'b0;
          extended_d = EXTENDED_EN && (leaf.mode == MODE_EXTENDED);
          report_kind_d = EVT_ABORTED;
          if (map.m_rst) begin
            state_d = ST_REPORT;
            cause_d = CAUSE_MISSION_RESET;
          end else if (map.dirty) begin
            state_d = ST_REORG;
            reorg_phase_d = RP_FETCH;
            start_wait_d = 1'b1;
            cause_d = CAUSE_SOFT;
          end else begin
            begin_run = 1'b1;
            run_extended = extended_d;
          end
        end
      end

      ST_RUN: begin
        if (map.m_rst) begin
          state_d = ST_REPORT;
          report_kind_d = EVT_ABORTED;
          cause_d = CAUSE_MISSION_RESET;
          halt_d = 1'b1;
        end else if (cur_op_q.final_read && test.grant) begin
          state_d = ST_LAST;
        end else if (abort_run) begin
          state_d = ST_HALT;
          report_kind_d = EVT_ABORTED;
          cause_d = abort_cause;
          halt_d = 1'b1;
        end
      end

      // No test operation is pending here, so a mission reset leaves DONE in place
      ST_LAST: begin
        state_d = ST_REPORT;
        report_kind_d = EVT_DONE;
      end

      // Drop the pending write-back and stop the signature for one cycle. An operation granted
      // in the abort cycle has settled by now, so the map status is current.
      ST_HALT: begin
        if (map.m_rst) begin
          state_d = ST_REPORT;
          report_kind_d = EVT_ABORTED;
          cause_d = CAUSE_MISSION_RESET;
        end else if ((report_kind_q == EVT_ABORTED) && map.dirty) begin
          state_d = ST_REORG;
          reorg_phase_d = RP_FETCH;
        end else begin
          state_d = ST_REPORT;
        end
      end

      ST_REORG: begin
        if (leaf.abort && start_wait_q) begin
          start_wait_d = 1'b0;
          cause_d = CAUSE_SOFT;
        end else if (leaf.start && !start_wait_q) begin
          start_wait_d = 1'b1;
          extended_d   = EXTENDED_EN && (leaf.mode == MODE_EXTENDED);
        end

        if (map.m_rst) begin
          state_d = ST_REPORT;
          report_kind_d = EVT_ABORTED;
          cause_d = CAUSE_MISSION_RESET;
          start_wait_d = 1'b0;
          halt_d = 1'b1;
        end else if (stall_now) begin
          state_d = ST_HALT;
          report_kind_d = EVT_PARKED;
          cause_d = CAUSE_STALLED;
          start_wait_d = 1'b0;
          halt_d = 1'b1;
        end else begin
          unique case (reorg_phase_q)
            RP_FETCH: begin
              if (!map.dirty) begin
                if (start_wait_d) begin
                  begin_run = 1'b1;
                  run_extended = extended_d;
                end else begin
                  state_d = ST_REPORT;
                end
              end else if (test.grant) begin
                reorg_phase_d = RP_GAP;
              end
            end
            RP_GAP: begin
              reorg_phase_d = map.fetch_kill ? RP_FETCH : RP_WRITE;
            end
            default: begin
              if (map.fetch_kill || test.grant) begin
                reorg_phase_d = RP_FETCH;
              end
            end
          endcase
        end
      end

      ST_REPORT: begin
        if (report_load) begin
          state_d = ST_IDLE;
        end
      end

      default: state_d = ST_INIT;
    endcase

    if (begin_run) begin
      state_d = ST_RUN;
      start_wait_d = 1'b0;
      run_begun_d = 1'b1;
      extended_d = run_extended;
    end
  end

  assign advance = (state_q == ST_RUN) && ((cur_op_q.valid && test.grant) || cur_op_q.gap);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q <= ST_INIT;
      reorg_phase_q <= RP_FETCH;
      extended_q <= 1'b0;
      start_wait_q <= 1'b0;
      run_begun_q <= 1'b0;
      report_kind_q <= EVT_ABORTED;
      cause_q <= CAUSE_NONE;
      halt_q <= 1'b0;
      sig_start_q <= 1'b0;
    end else begin
      state_q <= state_d;
      reorg_phase_q <= reorg_phase_d;
      extended_q <= extended_d;
      start_wait_q <= start_wait_d;
      run_begun_q <= run_begun_d;
      report_kind_q <= report_kind_d;
      cause_q <= cause_d;
      halt_q <= halt_d;
      sig_start_q <= begin_run;
    end
  end

  // Run active from its first issued operation
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (begin_run) begin
      active_q <= 1'b0;
    end else if ((state_q == ST_RUN) && test.grant) begin
      active_q <= 1'b1;
    end
  end

  // Precomputed march position, the grant only selects
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cur_op_q   <= '0;
      next_pos_q <= FIRST_POS;
    end else if (begin_run) begin
      cur_op_q   <= op_of(FIRST_POS);
      next_pos_q <= pos_step(FIRST_POS, run_extended);
    end else if (advance) begin
      cur_op_q   <= op_of(next_pos_q);
      next_pos_q <= pos_step(next_pos_q, extended_q);
    end
  end

  // Reorganization fetch
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fetch_addr_q <= '0;
      fetch_down_q <= 1'b0;
    end else if ((state_q == ST_REORG) && (reorg_phase_q == RP_FETCH) && test.grant) begin
      fetch_addr_q <= map.edge_addr;
      fetch_down_q <= map.edge_down;
    end
  end

endmodule
