// Test plan cover points

// The bound modules import no package, because this file is compiled ahead of the RTL
// in every test build. Conditions that need package names are formed in the bind
// connections, which resolve in the scope of the unit.

module obm_wrapper_cover #(
    parameter int unsigned WAIT_W  = 8,
    parameter int unsigned SPACING = 32
) (
    input logic              clk_i,
    input logic              mission_rst_ni,
    input logic              m_req_i,
    input logic              force_en,
    input logic [WAIT_W-1:0] force_wait,
    input logic              test_waiting,
    input logic              forced,
    input logic              edge_write,
    input logic              wb_refused,
    input logic              restore_up,
    input logic              restore_down,
    input logic              fetch_kill_run
);

  localparam int unsigned SINCE_W = $clog2(SPACING) + 1;

  logic                 req_low_seen_q;
  logic [   WAIT_W-1:0] waited_q;
  logic [  SINCE_W-1:0] since_force_q;
  logic [   WAIT_W-1:0] wait_limit;
  logic                 withheld;

  // Track the forced-slot conditions apart from the wrapper
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || forced) begin
      req_low_seen_q <= 1'b0;
    end else if (!m_req_i) begin
      req_low_seen_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || !test_waiting) begin
      waited_q <= '0;
    end else if (waited_q != '1) begin
      waited_q <= waited_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || forced) begin
      since_force_q <= '0;
    end else if (since_force_q != '1) begin
      since_force_q <= since_force_q + 1'b1;
    end
  end

  // Flag a slot that is due in every respect but the idle request cycle
  assign wait_limit = (force_wait == '0) ? '0 : force_wait - 1'b1;
  assign withheld = force_en && test_waiting && (waited_q >= wait_limit) &&
      (32'(since_force_q) >= SPACING - 1) && m_req_i && !req_low_seen_q;

  c_forced_slot_taken :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) forced);

  c_forced_slot_withheld :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) withheld && !forced);

  c_edge_write_in_restore :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) edge_write);

  c_write_back_refused :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) wb_refused);

  c_restore_step_up :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) restore_up);

  c_restore_step_down :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) restore_down);

  c_fetch_killed_in_run :
  cover property (@(posedge clk_i) disable iff (!mission_rst_ni) fetch_kill_run);

endmodule

bind obm_wrapper obm_wrapper_cover #(
    .WAIT_W (OBM_FORCE_WAIT_W),
    .SPACING(OBM_MIN_FORCE_SPACING)
) u_wrapper_cover (
    .clk_i         (clk_i),
    .mission_rst_ni(mission_rst_ni),
    .m_req_i       (m_req_i),
    .force_en      (cfg.force_en && FORCED_SLOT_EN),
    .force_wait    (cfg.force_wait),
    .test_waiting  (test.req_valid && !test.grant),
    .forced        (force_next),
    .edge_write    (map.mw_accept && map.reorg && map.dirty && (m_addr_i == map.edge_addr)),
    .wb_refused    (map.wb_refused),
    .restore_up    (map.reorg && test.grant && test.req_write && !map.wb_refused && !test.req_down),
    .restore_down  (map.reorg && test.grant && test.req_write && !map.wb_refused && test.req_down),
    .fetch_kill_run(map.fetch_kill && !map.reorg)
);

module obm_march_seq_cover (
    input logic       clk_i,
    input logic       rst_ni,
    input logic       m_rst,
    input logic [9:0] abort_in,
    input logic       parked,
    input logic       restoring,
    input logic       start_behind_restore,
    input logic       abort_cancels_start,
    input logic       mission_reset_in_run,
    input logic       mission_reset_in_restore,
    input logic       stalled,
    input logic       scan1_read
);

  c_abort_m1_scan1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[0]);

  c_abort_m1_scan2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[1]);

  c_abort_m2_scan1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[2]);

  c_abort_m2_scan2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[3]);

  c_abort_m3 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[4]);

  c_abort_m4_scan1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[5]);

  c_abort_m4_scan2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[6]);

  c_abort_m5_scan1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[7]);

  c_abort_m5_scan2 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[8]);

  c_abort_m6 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_in[9]);

  c_parked_event :
  cover property (@(posedge clk_i) disable iff (!rst_ni) parked);

  c_restoring_after_bist_reset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) restoring);

  c_start_behind_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) start_behind_restore);

  c_abort_cancels_waiting_start :
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort_cancels_start);

  c_mission_reset_in_run :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mission_reset_in_run);

  c_mission_reset_in_restore :
  cover property (@(posedge clk_i) disable iff (!rst_ni) mission_reset_in_restore);

  c_run_stalled :
  cover property (@(posedge clk_i) disable iff (!rst_ni) stalled && !m_rst);

  c_scan1_read_offered :
  cover property (@(posedge clk_i) disable iff (!rst_ni) scan1_read);

endmodule

// An abort counts in the element of the operation on offer, which the tag names
bind obm_march_seq obm_march_seq_cover u_march_seq_cover (
    .clk_i                   (clk_i),
    .rst_ni                  (rst_ni),
    .m_rst                   (map.m_rst),
    .abort_in                ({10{(state_q == ST_RUN) && !map.m_rst &&
                                  !(cur_op_q.final_read && test.grant) && abort_run}} & {
                                 cur_op_q.tag.sig == SIG_S6,
                                 cur_op_q.tag.sig == SIG_S5B,
                                 cur_op_q.tag.sig == SIG_S5,
                                 cur_op_q.tag.sig == SIG_S4B,
                                 cur_op_q.tag.sig == SIG_S4,
                                 cur_op_q.tag.sig == SIG_S3,
                                 cur_op_q.tag.sig == SIG_S2B,
                                 cur_op_q.tag.sig == SIG_S2,
                                 cur_op_q.tag.sig == SIG_S1B,
                                 cur_op_q.tag.sig == SIG_S1
                             }),
    .parked                  (leaf.evt_valid && leaf.evt_ready && (leaf.evt.kind == EVT_PARKED)),
    .restoring               (leaf.evt_valid && leaf.evt_ready && (leaf.evt.kind == EVT_RESTORING)),
    .start_behind_restore    (map.reorg && leaf.start),
    .abort_cancels_start     (map.reorg && leaf.abort && start_wait_q),
    .mission_reset_in_run    ((state_q == ST_RUN) && map.m_rst),
    .mission_reset_in_restore(map.reorg && map.m_rst),
    .stalled                 ((state_q == ST_RUN) && stall_now),
    .scan1_read              ((state_q == ST_RUN) && cur_op_q.valid && cur_op_q.tag.compress &&
                              (cur_op_q.tag.sig == SIG_S2))
);

module obm_sched_select_cover #(
    parameter int unsigned ND     = 8,
    parameter int unsigned PASS_W = 48
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input logic [ND-1:0][PASS_W-1:0]  pass,
    input logic [ND-1:0]              raise,
    input logic [PASS_W-1:0]          reference,
    input logic [PASS_W-1:0]          bound,
    input logic                       offset_fire,
    input logic                       aged_win
);

  logic [ND-1:0] clamped;

  // Find a pass that is held at the bound
  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      clamped[d] = !offset_fire && !(raise[d] && (pass[d] < reference)) && (pass[d] > bound);
    end
  end

  c_pass_clamp :
  cover property (@(posedge clk_i) disable iff (!rst_ni) |clamped);

  c_pass_offset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) offset_fire);

  c_aging_choice :
  cover property (@(posedge clk_i) disable iff (!rst_ni) aged_win);

endmodule

bind obm_sched_select obm_sched_select_cover #(
    .ND    (ND),
    .PASS_W(PASS_W)
) u_sched_select_cover (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .pass       (pass_q),
    .raise      (raise),
    .reference  (reference_q),
    .bound      (bound),
    .offset_fire(offset_fire),
    .aged_win   (win_valid_o && !elig_min[ELIG_KEY_W-2])
);

module obm_fail_log_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic full,
    input logic push,
    input logic pop,
    input logic drop
);

  c_log_full :
  cover property (@(posedge clk_i) disable iff (!rst_ni) full);

  c_log_overflow :
  cover property (@(posedge clk_i) disable iff (!rst_ni) drop);

  c_log_pop_with_push :
  cover property (@(posedge clk_i) disable iff (!rst_ni) pop && push);

endmodule

bind obm_fail_log obm_fail_log_cover u_fail_log_cover (
    .clk_i (clk_i),
    .rst_ni(rst_ni),
    .full  (full),
    .push  (do_push),
    .pop   (do_pop),
    .drop  (drop)
);

module obm_results_cover (
    input logic clk_i,
    input logic rst_ni,
    input logic irq_set_clear,
    input logic count_clear_inc
);

  c_w1c_set_and_clear :
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_set_clear);

  c_count_clear_and_increment :
  cover property (@(posedge clk_i) disable iff (!rst_ni) count_clear_inc);

endmodule

bind obm_results obm_results_cover u_results_cover (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .irq_set_clear  ((evt_failed && res.irq_clear[evt_domain][IRQ_FAIL]) ||
                     (becomes_starved && res.irq_clear[evt_domain][IRQ_STARVED])),
    .count_clear_inc(evt_in_range && |(res.count_clear[evt_domain] & count_inc))
);

module obm_apb_regs_cover #(
    parameter int unsigned ND       = 8,
    parameter int unsigned DOMAIN_W = 3
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   access,
    input logic                   write,
    input logic                   privileged,
    input logic                   aligned,
    input logic                   page_valid,
    input logic                   mapped,
    input logic                   cap_write,
    input logic                   weight_write,
    input logic [            4:0] field,
    input logic [   DOMAIN_W-1:0] domain,
    input logic [            4:0] cap,
    input logic [ND-1:0][    4:0] weights
);

  logic                cap_zero_q;
  logic                cap_high_q;
  logic                weight_zero_q;
  logic                weight_high_q;
  logic [DOMAIN_W-1:0] domain_q;

  // Remember a CAP or WEIGHT write of 0 or above 16 until its result is stored
  always_ff @(posedge clk_i) begin
    cap_zero_q    <= cap_write && (field == '0);
    cap_high_q    <= cap_write && (field > 5'd16);
    weight_zero_q <= weight_write && (field == '0);
    weight_high_q <= weight_write && (field > 5'd16);
    domain_q      <= domain;
  end

  c_pslverr_unaligned :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && !aligned);

  c_pslverr_bad_page :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && aligned && !page_valid);

  c_pslverr_unmapped_offset :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && aligned && page_valid && !mapped);

  c_pslverr_unprivileged_write :
  cover property (@(posedge clk_i) disable iff (!rst_ni) access && mapped && write && !privileged);

  c_cap_zero_stored_as_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_zero_q && (cap == 5'd1));

  c_cap_above_16_stored_as_16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cap_high_q && (cap == 5'd16));

  c_weight_zero_stored_as_1 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  weight_zero_q && (weights[domain_q] == 5'd1));

  c_weight_above_16_stored_as_16 :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  weight_high_q && (weights[domain_q] == 5'd16));

endmodule

bind obm_apb_regs obm_apb_regs_cover #(
    .ND      (ND),
    .DOMAIN_W($bits(domain))
) u_apb_regs_cover (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .access      (access_go),
    .write       (pwrite_i),
    .privileged  (pprot_i[0]),
    .aligned     (aligned),
    .page_valid  (global_page || domain_page),
    .mapped      (mapped),
    .cap_write   (global_sel_ctrl && pstrb_i[1]),
    .weight_write(domain_write && (domain_offset == REG_DCTRL[4:2]) && pstrb_i[1]),
    .field       (pwdata_i[12:8]),
    .domain      (domain),
    .cap         (cap_q),
    .weights     (dom_weight_q)
);
