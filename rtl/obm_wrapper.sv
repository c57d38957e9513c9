// Array wrapper

module obm_wrapper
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

    // Mission port
    input  logic             m_req_i,
    input  logic             m_we_i,
    input  logic [   AW-1:0] m_addr_i,
    input  logic [WIDTH-1:0] m_wdata_i,
    output logic             m_ready_o,
    output logic [WIDTH-1:0] m_rdata_o,
    output logic             m_rvalid_o,

    // Test side
    obm_test_if.wrap     test,
    obm_map_if.wrap      map,
    obm_tile_cfg_if.wrap cfg,

    // RAM pins
    output logic             ram_ce_o,
    output logic             ram_we_o,
    output logic [   AW-1:0] ram_addr_o,
    output logic [WIDTH-1:0] ram_wdata_o,
    input  logic [WIDTH-1:0] ram_rdata_i
);

  localparam logic [BW-1:0] DEPTH_B = BW'(DEPTH);
  localparam logic [BW-1:0] LAST_B = BW'(DEPTH - 1);
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);
  localparam int unsigned SPACING_W = $clog2(OBM_MIN_FORCE_SPACING);
  localparam logic [SPACING_W-1:0] SPACING_LOAD = SPACING_W'(OBM_MIN_FORCE_SPACING - 1);

  logic                 mission_rst;
  logic                 ready_q;
  logic                 accepted;
  logic                 m_write;
  logic                 force_next;

  logic     [   BW-1:0] b_q;
  logic                 p_low_q;
  logic                 p_high_q;
  logic     [   BW-1:0] b_d;
  logic                 p_low_d;
  logic                 p_high_d;
  logic                 b_zero;
  logic                 b_full;
  logic                 uniform;
  logic                 dirty;
  logic                 edge_down;
  logic     [   BW-1:0] b_below;
  logic     [   BW-1:0] b_above;
  logic     [   BW-1:0] b_up_next;
  logic     [   BW-1:0] b_down_next;
  logic     [   AW-1:0] edge_addr;
  logic     [   AW-1:0] up_addr;
  logic     [   AW-1:0] down_addr;
  logic                 m_pol;
  logic                 w_pol;
  logic                 edge_hit;
  logic                 edge_write;
  logic                 step_up;
  logic                 step_down;

  logic                 test_valid;
  logic                 test_write;
  logic     [   AW-1:0] test_addr;
  logic                 test_down;
  obm_tag_t             test_tag;
  logic                 test_grant;
  logic                 fetch_grant;
  logic                 wb_req;
  logic                 wb_legal;
  logic                 wb_write;
  logic                 wb_refused;

  logic                 fetch_live_q;
  logic                 fetch_full_q;
  logic     [   AW-1:0] fetch_addr_q;
  logic     [WIDTH-1:0] fetched_q;
  logic                 fetch_capture;
  logic                 fetch_hit;
  logic                 fetch_kill;

  logic                 rd_valid_q;
  obm_tag_t             rd_tag_q;
  logic                 m_rvalid_q;
  logic                 m_rpol_q;

  assign mission_rst = ~mission_rst_ni;

  // Unpack the test request
  assign test_valid = test.req_valid;
  assign test_write = test.req_write;
  assign test_addr = test.req_addr;
  assign test_down = test.req_down;
  assign test_tag = test.req_tag;

  // Arbitrate the slot, mission first
  assign m_ready_o = ready_q & mission_rst_ni;
  assign accepted = m_req_i & m_ready_o;
  assign m_write = accepted & m_we_i;
  assign test_grant = test_valid & ~accepted & mission_rst_ni;
  assign test.grant = test_grant;

  // Decode the map
  assign b_zero = b_q == '0;
  assign b_full = b_q == DEPTH_B;
  assign uniform = b_zero | b_full;
  assign dirty = (~b_zero & p_low_q) | (~b_full & p_high_q);
  assign edge_down = ~b_zero & p_low_q;
  assign b_below = b_q - BW'(1);
  assign b_above = b_q + BW'(1);
  assign edge_addr = edge_down ? b_below[AW-1:0] : b_q[AW-1:0];
  assign up_addr = uniform ? '0 : b_q[AW-1:0];
  assign down_addr = uniform ? LAST_ADDR : b_below[AW-1:0];
  assign b_up_next = uniform ? BW'(1) : b_above;
  assign b_down_next = uniform ? LAST_B : b_below;

  // Look up the mission polarity and the edge write
  assign m_pol = (BW'(m_addr_i) < b_q) ? p_low_q : p_high_q;
  assign edge_hit = map.reorg & dirty & (m_addr_i == edge_addr);
  assign edge_write = m_write & edge_hit;
  assign w_pol = m_pol & ~edge_hit;

  // Check the write-back against the fetch and the step edge
  assign wb_req = test_grant & test_write;
  assign wb_legal = fetch_live_q
                  & fetch_full_q
                  & (test_addr == fetch_addr_q)
                  & (test_addr == (test_down ? down_addr : up_addr));
  assign wb_write = wb_req & wb_legal;
  assign wb_refused = wb_req & ~wb_legal;
  assign fetch_grant = test_grant & ~test_write & test_tag.fetch;

  // Drive the RAM pins
  assign ram_ce_o = accepted | (test_grant & ~wb_refused);
  assign ram_we_o = m_write | wb_write;
  assign ram_addr_o = accepted ? m_addr_i : test_addr;
  assign ram_wdata_o = accepted ? (m_wdata_i ^ {WIDTH{w_pol}}) : ~fetched_q;

  // Step the map, then keep it canonical
  assign step_up = (wb_write & ~test_down) | (edge_write & ~edge_down);
  assign step_down = (wb_write & test_down) | (edge_write & edge_down);

  always_comb begin
    b_d = b_q;
    p_low_d = p_low_q;
    p_high_d = p_high_q;
    if (step_up) begin
      b_d = b_up_next;
      p_low_d = ~p_high_q;
      if (b_up_next == DEPTH_B) begin
        p_high_d = ~p_high_q;
      end
    end else if (step_down) begin
      b_d = b_down_next;
      p_high_d = ~p_low_q;
      if (b_down_next == '0) begin
        p_low_d = ~p_low_q;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni) begin
      b_q <= '0;
      p_low_q <= 1'b0;
      p_high_q <= 1'b0;
    end else begin
      b_q <= b_d;
      p_low_q <= p_low_d;
      p_high_q <= p_high_d;
    end
  end

  // Track the outstanding fetch
  assign fetch_capture = rd_valid_q & rd_tag_q.fetch;
  assign fetch_hit = m_write & fetch_live_q & (m_addr_i == fetch_addr_q);
  assign fetch_kill = fetch_hit | edge_write;

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || map.drop) begin
      fetch_live_q <= 1'b0;
      fetch_full_q <= 1'b0;
      fetch_addr_q <= '0;
    end else if (fetch_grant) begin
      fetch_live_q <= 1'b1;
      fetch_full_q <= 1'b0;
      fetch_addr_q <= test_addr;
    end else begin
      if (fetch_kill || wb_write) begin
        fetch_live_q <= 1'b0;
      end
      if (fetch_capture) begin
        fetch_full_q <= 1'b1;
      end
    end
  end

  // Capture the fetched word, left out of reset because the full flag qualifies it
  always_ff @(posedge clk_i) begin
    if (fetch_capture) begin
      fetched_q <= ram_rdata_i;
    end
  end

  // Return read data
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni) begin
      rd_valid_q <= 1'b0;
      rd_tag_q   <= '0;
      m_rvalid_q <= 1'b0;
      m_rpol_q   <= 1'b0;
    end else begin
      rd_valid_q <= test_grant & ~test_write;
      if (test_grant && !test_write) begin
        rd_tag_q <= test_tag;
      end
      m_rvalid_q <= accepted & ~m_we_i;
      if (accepted && !m_we_i) begin
        m_rpol_q <= m_pol;
      end
    end
  end

  assign test.rd_valid = rd_valid_q;
  assign test.rd_tag = rd_tag_q;
  assign test.rd_data = ram_rdata_i;
  assign m_rvalid_o = m_rvalid_q;
  assign m_rdata_o = ram_rdata_i ^ {WIDTH{m_rpol_q}};

  // Report map state and conflicts
  assign map.dirty = dirty;
  assign map.edge_addr = edge_addr;
  assign map.edge_down = edge_down;
  assign map.mw_accept = m_write;
  assign map.fetch_live = fetch_live_q;
  assign map.fetch_kill = fetch_kill;
  assign map.wb_refused = wb_refused;
  assign map.m_rst = mission_rst;

  // Forced slots
  if (FORCED_SLOT_EN) begin : g_forced
    logic [OBM_FORCE_WAIT_W-1:0] wait_q;
    logic [OBM_FORCE_WAIT_W-1:0] wait_limit;
    logic [       SPACING_W-1:0] spacing_q;
    logic                        req_low_seen_q;
    logic                        test_waiting;
    logic                        waited_enough;

    assign test_waiting = test_valid & ~test_grant;
    assign wait_limit = (cfg.force_wait == '0) ? '0 : cfg.force_wait - OBM_FORCE_WAIT_W'(1);
    assign waited_enough = test_waiting & (wait_q >= wait_limit);
    assign force_next = cfg.force_en
                      & waited_enough
                      & (spacing_q == '0)
                      & (req_low_seen_q | ~m_req_i)
                      & mission_rst_ni;

    // Count consecutive waiting cycles
    always_ff @(posedge clk_i) begin
      if (!mission_rst_ni || !test_waiting) begin
        wait_q <= '0;
      end else if (wait_q != '1) begin
        wait_q <= wait_q + OBM_FORCE_WAIT_W'(1);
      end
    end

    // Space forced slots. Mission reset loads the spacing as if the first cycle after release
    // were a forced slot, because ready is low in that cycle too.
    always_ff @(posedge clk_i) begin
      if (!mission_rst_ni || force_next) begin
        spacing_q <= SPACING_LOAD;
      end else if (spacing_q != '0) begin
        spacing_q <= spacing_q - SPACING_W'(1);
      end
    end

    // Remember an idle request cycle since the last low-ready cycle
    always_ff @(posedge clk_i) begin
      if (!mission_rst_ni || force_next) begin
        req_low_seen_q <= 1'b0;
      end else if (!m_req_i) begin
        req_low_seen_q <= 1'b1;
      end
    end
  end else begin : g_no_forced
    logic unused_cfg;

    // Sink the configuration, which has no reader in this build
    assign unused_cfg = ^{cfg.force_en, cfg.force_wait};
    assign force_next = 1'b0;
  end

  // Register ready, low in the first cycle after mission reset. The AND with the reset input
  // in m_ready_o keeps ready low in the first reset cycle as well.
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= ~force_next;
    end
  end

endmodule
