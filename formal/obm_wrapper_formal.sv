// Wrapper proof harness

module obm_wrapper_formal
  import obm_pkg::*;
#(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter int unsigned RESTORE_BOUND = 3 * DEPTH,
    parameter bit CHECK_FETCH = 1'b1,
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

    // Free test side
    input logic                            test_valid_i,
    input logic                            test_write_i,
    input logic     [              AW-1:0] test_addr_i,
    input logic                            test_down_i,
    input obm_tag_t                        test_tag_i,
    input logic                            reorg_i,
    input logic                            drop_i,
    input logic                            force_en_i,
    input logic     [OBM_FORCE_WAIT_W-1:0] force_wait_i,

    // Hand the test side to the restore driver
    input logic restore_i
);

  localparam logic [BW-1:0] DEPTH_B = BW'(DEPTH);
  localparam logic [AW-1:0] LAST_ADDR = AW'(DEPTH - 1);
  localparam int unsigned IDLE_W = $clog2(RESTORE_BOUND + 1) + 1;

  typedef enum logic [1:0] {
    DRIVE_FETCH,
    DRIVE_GAP,
    DRIVE_WRITE_BACK
  } drive_e;

  obm_test_if #(
      .AW(AW),
      .W (WIDTH)
  ) test ();
  obm_map_if #(.AW(AW)) map ();
  obm_tile_cfg_if cfg ();

  logic                             ram_ce;
  logic                             ram_we;
  logic     [    AW-1:0]            ram_addr;
  logic     [ WIDTH-1:0]            ram_wdata;
  logic     [ WIDTH-1:0]            ram_rdata;

  // The flag starts low so that nothing is checked before the first mission reset, which is
  // the only event that gives the wrapper and the shadow a known state.
  /* verilator lint_off PROCASSINIT */
  logic                             started_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic     [ DEPTH-1:0][WIDTH-1:0] ram_word;
  logic     [ DEPTH-1:0][WIDTH-1:0] shadow_q;
  logic     [ DEPTH-1:0]            word_pol;
  logic     [    AW-1:0]            read_addr_q;
  logic                             read_pending_q;
  logic                             accepted;
  logic                             m_write;

  logic     [    BW-1:0]            b;
  logic                             p_low;
  logic                             p_high;
  logic                             b_inner;
  logic                             up_legal;
  logic                             down_legal;
  logic                             test_ram_write;
  logic                             spec_live_q;
  logic                             spec_full_q;
  logic     [    AW-1:0]            spec_addr_q;
  logic                             spec_step_legal;
  logic                             spec_legal;

  drive_e                           drive_q;
  logic     [    AW-1:0]            drive_addr_q;
  logic                             drive_down_q;
  logic                             drive_valid;
  logic                             drive_write;
  logic     [    AW-1:0]            drive_addr;
  logic                             drive_down;
  obm_tag_t                         drive_tag;
  logic                             idle_dirty;
  logic     [IDLE_W-1:0]            idle_q;
  logic     [IDLE_W-1:0]            dirty_words;
  logic     [IDLE_W-1:0]            phase_credit;

  // Device under proof
  obm_wrapper #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .FORCED_SLOT_EN(FORCED_SLOT_EN)
  ) u_wrapper (
      .clk_i(clk_i),
      .mission_rst_ni(mission_rst_ni),
      .m_req_i(m_req_i),
      .m_we_i(m_we_i),
      .m_addr_i(m_addr_i),
      .m_wdata_i(m_wdata_i),
      .m_ready_o(m_ready_o),
      .m_rdata_o(m_rdata_o),
      .m_rvalid_o(m_rvalid_o),
      .test(test.wrap),
      .map(map.wrap),
      .cfg(cfg.wrap),
      .ram_ce_o(ram_ce),
      .ram_we_o(ram_we),
      .ram_addr_o(ram_addr),
      .ram_wdata_o(ram_wdata),
      .ram_rdata_i(ram_rdata)
  );

  // RAM with arbitrary contents
  obm_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk_i(clk_i),
      .ce_i(ram_ce),
      .we_i(ram_we),
      .addr_i(ram_addr),
      .wdata_i(ram_wdata),
      .rdata_o(ram_rdata)
  );

  // Select the test side
  assign test.req_valid = restore_i ? drive_valid : test_valid_i;
  assign test.req_write = restore_i ? drive_write : test_write_i;
  assign test.req_addr = restore_i ? drive_addr : test_addr_i;
  assign test.req_down = restore_i ? drive_down : test_down_i;
  assign test.req_tag = restore_i ? drive_tag : test_tag_i;
  assign map.reorg = restore_i | reorg_i;
  assign map.drop = ~restore_i & drop_i;
  assign cfg.force_en = force_en_i;
  assign cfg.force_wait = force_wait_i;
  assign cfg.stall_limit = '0;

  // Keep addresses below DEPTH, a usage rule of the mission port and of the sequencer
  a_mission_addr :
  assume property (@(posedge clk_i) !m_req_i || (BW'(m_addr_i) < DEPTH_B));

  a_test_addr :
  assume property (@(posedge clk_i) restore_i || !test_valid_i || (BW'(test_addr_i) < DEPTH_B));

  // Mission accesses
  assign accepted = m_req_i & m_ready_o;
  assign m_write = accepted & m_we_i;

  // Read the map and the stored words
  assign b = u_wrapper.b_q;
  assign p_low = u_wrapper.p_low_q;
  assign p_high = u_wrapper.p_high_q;
  assign b_inner = (b != '0) && (b != DEPTH_B);

  for (genvar a = 0; a < DEPTH; a++) begin : g_word
    assign ram_word[a] = u_ram.mem[a];
    assign word_pol[a] = (BW'(a) < b) ? p_low : p_high;
  end

  // Keep the true value of every word
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni) begin
      started_q <= 1'b1;
    end
  end

  for (genvar a = 0; a < DEPTH; a++) begin : g_shadow
    always_ff @(posedge clk_i) begin
      if (!mission_rst_ni) begin
        shadow_q[a] <= ram_word[a];
      end else if (m_write && m_addr_i == AW'(a)) begin
        shadow_q[a] <= m_wdata_i;
      end
    end
  end

  // Remember each accepted read
  always_ff @(posedge clk_i) begin
    read_pending_q <= accepted & ~m_we_i;
    if (accepted && !m_we_i) begin
      read_addr_q <= m_addr_i;
    end
  end

  // Legal steps as the specification states them
  assign up_legal = b_inner ? (BW'(ram_addr) == b) : (ram_addr == '0);
  assign down_legal = b_inner ? (BW'(ram_addr) + BW'(1) == b) : (ram_addr == LAST_ADDR);
  assign test_ram_write = ram_we & ~accepted;

  // Track the outstanding fetch as the specification states it
  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || map.drop) begin
      spec_live_q <= 1'b0;
      spec_full_q <= 1'b0;
      spec_addr_q <= '0;
    end else if (test.grant && !test.req_write && test.req_tag.fetch) begin
      spec_live_q <= 1'b1;
      spec_full_q <= 1'b0;
      spec_addr_q <= test.req_addr;
    end else begin
      if ((m_write && m_addr_i == spec_addr_q)
          || (m_write && map.reorg && map.dirty && m_addr_i == map.edge_addr)
          || (test.grant && test.req_write && spec_legal)) begin
        spec_live_q <= 1'b0;
      end
      if (test.rd_valid && test.rd_tag.fetch) begin
        spec_full_q <= 1'b1;
      end
    end
  end

  assign spec_step_legal = b_inner ? (test.req_down ? (BW'(test.req_addr) + BW'(1) == b)
                                                    : (BW'(test.req_addr) == b))
                                   : (test.req_addr == (test.req_down ? LAST_ADDR : '0));
  assign spec_legal = spec_live_q & spec_full_q & (test.req_addr == spec_addr_q) & spec_step_legal;

  // Restore driver: fetch the edge, wait for its data, write it back
  assign drive_valid = map.dirty
                     & ((drive_q == DRIVE_FETCH) | ((drive_q == DRIVE_WRITE_BACK) & map.fetch_live));
  assign drive_write = drive_q == DRIVE_WRITE_BACK;
  assign drive_addr = (drive_q == DRIVE_FETCH) ? map.edge_addr : drive_addr_q;
  assign drive_down = (drive_q == DRIVE_FETCH) ? map.edge_down : drive_down_q;
  always_comb begin
    drive_tag = '0;
    drive_tag.fetch = drive_q == DRIVE_FETCH;
  end

  always_ff @(posedge clk_i) begin
    if (!mission_rst_ni || !restore_i) begin
      drive_q <= DRIVE_FETCH;
      drive_addr_q <= '0;
      drive_down_q <= 1'b0;
    end else begin
      case (drive_q)
        DRIVE_FETCH: begin
          if (test.grant) begin
            drive_q <= DRIVE_GAP;
            drive_addr_q <= map.edge_addr;
            drive_down_q <= map.edge_down;
          end
        end
        DRIVE_GAP: begin
          drive_q <= map.fetch_kill ? DRIVE_FETCH : DRIVE_WRITE_BACK;
        end
        DRIVE_WRITE_BACK: begin
          if (test.grant || !map.fetch_live) begin
            drive_q <= DRIVE_FETCH;
          end
        end
        default: begin
          drive_q <= DRIVE_FETCH;
        end
      endcase
    end
  end

  // Count idle mission cycles with a dirty map under restore
  assign idle_dirty = restore_i & mission_rst_ni & ~m_req_i & map.dirty;

  always_ff @(posedge clk_i) begin
    if (!idle_dirty) begin
      idle_q <= '0;
    end else if (idle_q != '1) begin
      idle_q <= idle_q + IDLE_W'(1);
    end
  end

  // Count the complemented words and the restore steps already done on the edge word
  assign dirty_words = (p_low ? IDLE_W'(b) : '0) + (p_high ? IDLE_W'(DEPTH_B - b) : '0);
  assign phase_credit = (drive_q == DRIVE_GAP) ? IDLE_W'(1)
                      : (drive_q == DRIVE_WRITE_BACK) ? IDLE_W'(2) : '0;

  // Data
  for (genvar a = 0; a < DEPTH; a++) begin : g_true
    p_raw_is_true_xor_pol :
    assert property (@(posedge clk_i) !started_q || (ram_word[a] == (shadow_q[a] ^ {WIDTH{word_pol[a]}})));

    p_clean_is_true :
    assert property (@(posedge clk_i) !started_q || map.dirty || (ram_word[a] == shadow_q[a]));
  end

  p_read_true :
  assert property (@(posedge clk_i) !started_q || !m_rvalid_o || (m_rdata_o == shadow_q[read_addr_q]));

  p_read_once :
  assert property (@(posedge clk_i) !started_q || (m_rvalid_o == read_pending_q));

  // Map
  p_map_canonical :
  assert property (@(posedge clk_i) !started_q || ((b <= DEPTH_B) && (b_inner == (p_low != p_high))));

  // RAM port
  p_port_exclusive :
  assert property (@(posedge clk_i) !(accepted && test.grant) && (!ram_ce || accepted || test.grant));

  p_test_write_legal :
  assert property (@(posedge clk_i) !started_q || !test_ram_write
    || ((test.req_down ? down_legal : up_legal) && (ram_wdata == ~ram_word[ram_addr])));

  // Fetch tracking and write-back refusal, exactly as the specification states them
  if (CHECK_FETCH) begin : g_fetch
    p_write_back_decision :
    assert property (@(posedge clk_i) !started_q || !(test.grant && test.req_write)
      || ((ram_we == spec_legal) && (map.wb_refused == !spec_legal)));

    p_fetch_as_specified :
    assert property (@(posedge clk_i) !started_q || ((map.fetch_live == spec_live_q)
      && (!spec_live_q || ((u_wrapper.fetch_addr_q == spec_addr_q)
                           && (u_wrapper.fetch_full_q == spec_full_q)))));
  end

  // Helper: a live fetch is of a stored word and holds it once its data has returned
  p_fetch_holds_word :
  assert property (@(posedge clk_i) !started_q || !u_wrapper.fetch_live_q
    || ((BW'(u_wrapper.fetch_addr_q) < DEPTH_B)
        && (!u_wrapper.fetch_full_q || (u_wrapper.fetched_q == ram_word[u_wrapper.fetch_addr_q]))));

  // Reachability
  c_read_complemented :
  cover property (@(posedge clk_i) started_q && m_rvalid_o && u_wrapper.m_rpol_q);

  c_write_back :
  cover property (@(posedge clk_i) started_q && test_ram_write);

  c_edge_write :
  cover property (@(posedge clk_i) started_q && u_wrapper.edge_write);

  c_refused :
  cover property (@(posedge clk_i) started_q && map.wb_refused);

  c_restore_longest :
  cover property (@(posedge clk_i) started_q && (idle_q == IDLE_W'(RESTORE_BOUND)));

  // Progress
  p_restore_bound :
  assert property (@(posedge clk_i) !started_q || (idle_q <= IDLE_W'(RESTORE_BOUND)));

  // Helper: the driver's fetch is the wrapper's fetch of the edge word
  p_restore_driver :
  assert property (@(posedge clk_i) !started_q || !restore_i
    || (((drive_q != DRIVE_GAP) || (map.fetch_live && test.rd_valid && test.rd_tag.fetch))
        && ((drive_q != DRIVE_WRITE_BACK) || !map.fetch_live || u_wrapper.fetch_full_q)
        && ((drive_q == DRIVE_FETCH) || !map.fetch_live
            || ((u_wrapper.fetch_addr_q == drive_addr_q) && (drive_addr_q == map.edge_addr)
                && (drive_down_q == map.edge_down) && map.dirty))));

  // Helper: three cycles per complemented word once the mission is idle
  p_restore_credit :
  assert property (@(posedge clk_i) !started_q || (idle_q == '0)
    || (32'(idle_q) + 32'(3) * 32'(dirty_words) <= 32'(3 * DEPTH) + 32'(phase_credit)));

endmodule
