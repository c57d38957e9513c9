// Array wrapper checker

module obm_wrapper_chk
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8,
    parameter bit FORCED_SLOT_EN = 1'b1,
    localparam int unsigned AW = $clog2(DEPTH),
    localparam int unsigned BW = $clog2(DEPTH + 1)
) (
    input logic clk_i,
    input logic mission_rst_ni,

    input logic             m_req_i,
    input logic             m_we_i,
    input logic [   AW-1:0] m_addr_i,
    input logic [WIDTH-1:0] m_wdata_i,
    input logic             m_ready_o,
    input logic [WIDTH-1:0] m_rdata_o,
    input logic             m_rvalid_o,

    input logic                 test_valid,
    input logic                 test_write,
    input logic     [   AW-1:0] test_addr,
    input logic                 test_down,
    input obm_tag_t             test_tag,
    input logic                 test_grant,
    input logic                 rd_valid,
    input obm_tag_t             rd_tag,
    input logic     [WIDTH-1:0] rd_data,

    input logic          reorg,
    input logic          drop,
    input logic          dirty,
    input logic [AW-1:0] edge_addr,
    input logic          edge_down,
    input logic          fetch_live,
    input logic          fetch_kill,
    input logic          wb_refused,
    input logic          m_rst,

    input logic                        force_en,
    input logic [OBM_FORCE_WAIT_W-1:0] force_wait,

    input logic             ram_ce_o,
    input logic             ram_we_o,
    input logic [   AW-1:0] ram_addr_o,
    input logic [WIDTH-1:0] ram_wdata_o,
    input logic [WIDTH-1:0] ram_rdata_i,

    input logic [BW-1:0] b_q,
    input logic          p_low_q,
    input logic          p_high_q
);

  localparam logic [BW-1:0] DEPTH_B = BW'(DEPTH);
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);
  localparam int unsigned SPACING = OBM_MIN_FORCE_SPACING;
  localparam int unsigned SINCE_W = $clog2(SPACING) + 1;

  // Set by a testbench that presents illegal write-backs on purpose
  bit                          allow_illegal_wb = 1'b0;

  logic                        accepted;
  logic                        m_write;
  logic                        rst_n_past;
  logic                        inner;
  logic                        b_inner;
  logic                        b_uniform;
  logic [                AW:0] b_wide;
  logic                        pol_m;
  logic                        pol_t;
  logic                        spec_dirty;
  logic                        spec_edge_down;
  logic [              AW-1:0] spec_edge;
  logic                        spec_up_ok;
  logic                        spec_down_ok;
  logic                        spec_edge_write;
  logic                        fetch_ok_q;
  logic                        fetch_data_ok_q;
  logic [              AW-1:0] fetch_addr_q;
  logic [           WIDTH-1:0] fetch_data_q;
  logic                        wb_spec_legal;
  logic                        wb_landed;
  logic                        slot_low;
  logic                        forced;
  logic [OBM_FORCE_WAIT_W-1:0] wait_run;
  logic [OBM_FORCE_WAIT_W-1:0] wait_run_q;
  logic [OBM_FORCE_WAIT_W-1:0] force_wait_eff;
  logic [         SINCE_W-1:0] since_q;
  logic                        low_seen_q;
  logic                        force_due;

  assign accepted = m_req_i & m_ready_o;
  assign m_write = accepted & m_we_i;
  assign inner = mission_rst_ni & rst_n_past;

  always_ff @(posedge clk_i) begin
    rst_n_past <= mission_rst_ni;
  end

  // Map as the specification states it
  assign b_wide = (AW + 1)'(b_q);
  assign b_inner = (b_q != '0) && (b_q != DEPTH_B);
  assign b_uniform = !b_inner;
  assign pol_m = ((AW + 1)'(m_addr_i) < b_wide) ? p_low_q : p_high_q;
  assign pol_t = ((AW + 1)'(test_addr) < b_wide) ? p_low_q : p_high_q;
  assign spec_dirty = ((b_q > '0) && p_low_q) || ((b_q < DEPTH_B) && p_high_q);
  assign spec_edge_down = (b_q > '0) && p_low_q;
  assign spec_edge = spec_edge_down ? AW'(b_wide - 1) : AW'(b_wide);
  assign spec_up_ok = (b_inner && ((AW + 1)'(test_addr) == b_wide))
                   || (b_uniform && (test_addr == '0));
  assign spec_down_ok = (b_inner && ((AW + 1)'(test_addr) + 1 == b_wide))
                     || (b_uniform && (test_addr == LAST_ADDR));
  assign spec_edge_write = m_write && reorg && spec_dirty && (m_addr_i == spec_edge);

  // Outstanding fetch as the specification states it
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || drop) begin
      fetch_ok_q <= 1'b0;
      fetch_data_ok_q <= 1'b0;
    end else if (test_grant && !test_write && test_tag.fetch) begin
      fetch_ok_q <= 1'b1;
      fetch_data_ok_q <= 1'b0;
      fetch_addr_q <= test_addr;
    end else begin
      if ((m_write && m_addr_i == fetch_addr_q) || spec_edge_write || wb_landed) begin
        fetch_ok_q <= 1'b0;
      end
      if (rd_valid && rd_tag.fetch) begin
        fetch_data_ok_q <= 1'b1;
        fetch_data_q <= rd_data;
      end
    end
  end

  assign wb_spec_legal = fetch_ok_q
                       && fetch_data_ok_q
                       && (test_addr == fetch_addr_q)
                       && (test_down ? spec_down_ok : spec_up_ok);
  assign wb_landed = test_grant && test_write && wb_spec_legal;

  // Slot accounting
  assign slot_low = mission_rst_ni && !m_ready_o;
  assign forced = inner && !m_ready_o;
  assign wait_run = (test_valid && !test_grant)
                  ? ((wait_run_q == '1) ? wait_run_q : wait_run_q + 1'b1) : '0;
  assign force_wait_eff = (force_wait == '0) ? OBM_FORCE_WAIT_W'(1) : force_wait;
  assign force_due = FORCED_SLOT_EN
                  && force_en
                  && (wait_run >= force_wait_eff)
                  && (since_q >= SINCE_W'(SPACING - 1))
                  && (low_seen_q || !m_req_i);

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni) begin
      wait_run_q <= '0;
      since_q <= '0;
      low_seen_q <= 1'b0;
    end else begin
      wait_run_q <= wait_run;
      if (slot_low) begin
        since_q <= SINCE_W'(1);
        low_seen_q <= !m_req_i;
      end else begin
        if (since_q != '1) begin
          since_q <= since_q + 1'b1;
        end
        if (!m_req_i) begin
          low_seen_q <= 1'b1;
        end
      end
    end
  end

  // Map
  p_map_canonical :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) (b_q <= DEPTH_B) && (b_inner == (p_low_q != p_high_q)));

  p_map_outputs :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    (dirty == spec_dirty) && (edge_down == spec_edge_down) && (!spec_dirty || edge_addr == spec_edge));

  p_map_reset :
  assert property (@(posedge clk_i) !mission_rst_ni |=> (b_q == '0) && !p_low_q && !p_high_q);

  p_map_still :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    !(wb_landed || spec_edge_write) |=> $stable(
      b_q
  ) && $stable(
      p_low_q
  ) && $stable(
      p_high_q
  ));

  p_map_step_up :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    (wb_landed && !test_down) || (spec_edge_write && !spec_edge_down)
    |=> (b_wide == $past(
      (AW + 1)'(ram_addr_o)
  ) + 1) && (p_low_q == !$past(
      accepted ? pol_m : pol_t
  )) && (b_q != DEPTH_B || p_high_q == p_low_q));

  p_map_step_down :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    (wb_landed && test_down) || (spec_edge_write && spec_edge_down)
    |=> (b_wide == $past(
      (AW + 1)'(ram_addr_o)
  )) && (p_high_q == !$past(
      accepted ? pol_m : pol_t
  )) && (b_q != '0 || p_high_q == p_low_q));

  // Write-back
  p_wb_legal :
  assert property (@(posedge clk_i) disable iff (allow_illegal_wb)
    test_grant && test_write |-> wb_spec_legal);

  p_wb_decision :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    test_grant && test_write |-> (ram_ce_o == wb_spec_legal) && (ram_we_o == wb_spec_legal)
                                  && (wb_refused == !wb_spec_legal));

  p_wb_data :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    wb_landed |-> (ram_addr_o == test_addr) && (ram_wdata_o == ~fetch_data_q));

  p_wb_refused_only_for_write_back :
  assert property (@(posedge clk_i) wb_refused |-> test_grant && test_write);

  p_fetch_live :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) fetch_live == fetch_ok_q);

  p_fetch_kill :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    fetch_kill == (spec_edge_write || (m_write && fetch_ok_q && m_addr_i == fetch_addr_q)));

  // Mission access
  p_mission_addr_range :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) accepted |-> (BW'(m_addr_i) < DEPTH_B));

  p_test_addr_range :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) test_grant |-> (BW'(test_addr) < DEPTH_B));

  p_mission_first :
  assert property (@(posedge clk_i)
    accepted |-> ram_ce_o && (ram_we_o == m_we_i) && (ram_addr_o == m_addr_i) && !test_grant);

  p_mission_write_data :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    m_write |-> ram_wdata_o == (spec_edge_write ? m_wdata_i : m_wdata_i ^ {WIDTH{pol_m}}));

  p_mission_read_return :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni)
    accepted && !m_we_i |=> m_rvalid_o && (m_rdata_o == (ram_rdata_i ^ {WIDTH{$past(
      pol_m
  )}})));

  p_mission_rvalid_source :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) m_rvalid_o |-> $past(
      accepted && !m_we_i
  ));

  // Test access
  p_test_grant :
  assert property (@(posedge clk_i) test_grant == (test_valid && !accepted && mission_rst_ni));

  p_test_ram_access :
  assert property (@(posedge clk_i)
    test_grant && !wb_refused |-> ram_ce_o && (ram_addr_o == test_addr) && (ram_we_o == test_write));

  p_test_idle_ram :
  assert property (@(posedge clk_i) !accepted && !test_grant |-> !ram_ce_o);

  p_test_read_return :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) test_grant && !test_write |=> rd_valid && (rd_tag == $past(
      test_tag
  )) && (rd_data == ram_rdata_i));

  p_test_rd_valid_source :
  assert property (@(posedge clk_i) disable iff (!mission_rst_ni) rd_valid |-> $past(
      test_grant && !test_write
  ));

  // Mission reset
  p_reset_no_ready :
  assert property (@(posedge clk_i) !mission_rst_ni |-> !m_ready_o);

  p_reset_no_test :
  assert property (@(posedge clk_i) !mission_rst_ni |-> !test_grant && !ram_ce_o && m_rst);

  p_release_no_ready :
  assert property (@(posedge clk_i) mission_rst_ni && !rst_n_past |-> !m_ready_o);

  // Ready and forced slots
  p_wait_one_cycle :
  assert property (@(posedge clk_i) slot_low |=> !mission_rst_ni || m_ready_o);

  p_forced_spacing :
  assert property (@(posedge clk_i) slot_low |=> !forced [* (SPACING - 1)]);

  p_forced_rule :
  assert property (@(posedge clk_i) inner |-> (forced == $past(force_due)));

  if (!FORCED_SLOT_EN) begin : g_no_forced
    p_forced_absent :
    assert property (@(posedge clk_i) !forced);
  end

endmodule

bind obm_wrapper obm_wrapper_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .FORCED_SLOT_EN(FORCED_SLOT_EN)
) u_wrapper_chk (
    .clk_i(clk_i),
    .mission_rst_ni(mission_rst_ni),
    .m_req_i(m_req_i),
    .m_we_i(m_we_i),
    .m_addr_i(m_addr_i),
    .m_wdata_i(m_wdata_i),
    .m_ready_o(m_ready_o),
    .m_rdata_o(m_rdata_o),
    .m_rvalid_o(m_rvalid_o),
    .test_valid(test.req_valid),
    .test_write(test.req_write),
    .test_addr(test.req_addr),
    .test_down(test.req_down),
    .test_tag(test.req_tag),
    .test_grant(test.grant),
    .rd_valid(test.rd_valid),
    .rd_tag(test.rd_tag),
    .rd_data(test.rd_data),
    .reorg(map.reorg),
    .drop(map.drop),
    .dirty(map.dirty),
    .edge_addr(map.edge_addr),
    .edge_down(map.edge_down),
    .fetch_live(map.fetch_live),
    .fetch_kill(map.fetch_kill),
    .wb_refused(map.wb_refused),
    .m_rst(map.m_rst),
    .force_en(cfg.force_en),
    .force_wait(cfg.force_wait),
    .ram_ce_o(ram_ce_o),
    .ram_we_o(ram_we_o),
    .ram_addr_o(ram_addr_o),
    .ram_wdata_o(ram_wdata_o),
    .ram_rdata_i(ram_rdata_i),
    .b_q(b_q),
    .p_low_q(p_low_q),
    .p_high_q(p_high_q)
);
