// Wrapper invariants as temporal properties

module obm_wrapper_formal_chk #(
    parameter int unsigned DEPTH = 8,
    parameter int unsigned WIDTH = 4,
    parameter int unsigned RESTORE_BOUND = 3 * DEPTH,
    localparam int unsigned AW = $clog2(DEPTH)
) (
    input logic clk_i,
    input logic started_q,

    input logic             accepted,
    input logic             m_we_i,
    input logic [   AW-1:0] m_addr_i,
    input logic [WIDTH-1:0] m_wdata_i,
    input logic             m_rvalid_o,
    input logic [WIDTH-1:0] m_rdata_o,

    input logic [DEPTH-1:0][WIDTH-1:0] ram_word,
    input logic [DEPTH-1:0][WIDTH-1:0] shadow_q,
    input logic [DEPTH-1:0]            word_pol,
    input logic                        dirty,
    input logic                        edge_write,

    input logic             test_ram_write,
    input logic             test_down,
    input logic             up_legal,
    input logic             down_legal,
    input logic [   AW-1:0] ram_addr,
    input logic [WIDTH-1:0] ram_wdata,

    input logic idle_dirty
);

  logic [WIDTH-1:0] mission_true;
  logic [   AW-1:0] last_addr_q;
  logic [WIDTH-1:0] last_stored;
  logic             last_pol;
  logic [WIDTH-1:0] test_stored;
  logic [DEPTH-1:0] mission_bit;
  logic [DEPTH-1:0] test_bit;

  // Select the words that the mission and the test address
  assign mission_true = shadow_q[m_addr_i];
  assign last_stored = ram_word[last_addr_q];
  assign last_pol = word_pol[last_addr_q];
  assign test_stored = ram_word[ram_addr];
  assign mission_bit = DEPTH'(1) << m_addr_i;
  assign test_bit = DEPTH'(1) << ram_addr;

  always_ff @(posedge clk_i) begin
    last_addr_q <= m_addr_i;
  end

  // Every mission read returns the value of the last mission write
  a_read_true :
  assert property (@(posedge clk_i) disable iff (!started_q)
    accepted && !m_we_i |=> m_rvalid_o && (m_rdata_o == $past(
      mission_true
  )));

  // A mission write lands with the polarity of its word
  a_write_stored :
  assert property (@(posedge clk_i) disable iff (!started_q)
    accepted && m_we_i |=> last_stored == ($past(
      m_wdata_i
  ) ^ {WIDTH{last_pol}}));

  // A clean map leaves the whole array true
  a_clean_true :
  assert property (@(posedge clk_i) disable iff (!started_q) !dirty |-> ram_word == shadow_q);

  a_cleaned_true :
  assert property (@(posedge clk_i) disable iff (!started_q) $fell(dirty) |-> ram_word == shadow_q);

  // A test write is a legal step that complements one word and flips its polarity alone
  a_test_write_step :
  assert property (@(posedge clk_i) disable iff (!started_q)
    test_ram_write |-> (test_down ? down_legal : up_legal) && (ram_wdata == ~test_stored));

  a_test_write_flips_one :
  assert property (@(posedge clk_i) disable iff (!started_q) test_ram_write |=> ((word_pol ^ $past(
      word_pol
  )) == $past(
      test_bit
  )));

  a_edge_write_flips_one :
  assert property (@(posedge clk_i) disable iff (!started_q) edge_write |=> ((word_pol ^ $past(
      word_pol
  )) == $past(
      mission_bit
  )));

  // A restore with the mission idle ends within the bound
  a_restore_bound :
  assert property (@(posedge clk_i) disable iff (!started_q)
    idle_dirty [* RESTORE_BOUND] |=> !idle_dirty);

endmodule

bind obm_wrapper_formal obm_wrapper_formal_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .RESTORE_BOUND(RESTORE_BOUND)
) u_formal_chk (
    .clk_i(clk_i),
    .started_q(started_q),
    .accepted(accepted),
    .m_we_i(m_we_i),
    .m_addr_i(m_addr_i),
    .m_wdata_i(m_wdata_i),
    .m_rvalid_o(m_rvalid_o),
    .m_rdata_o(m_rdata_o),
    .ram_word(ram_word),
    .shadow_q(shadow_q),
    .word_pol(word_pol),
    .dirty(map.dirty),
    .edge_write(u_wrapper.edge_write),
    .test_ram_write(test_ram_write),
    .test_down(test.req_down),
    .up_legal(up_legal),
    .down_legal(down_legal),
    .ram_addr(ram_addr),
    .ram_wdata(ram_wdata),
    .idle_dirty(idle_dirty)
);
