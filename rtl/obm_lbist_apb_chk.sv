// Logic BIST register file checks

module obm_lbist_apb_chk
  import obm_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned RING_W     = 64,
    parameter int unsigned MISR_W     = 64,
    parameter int unsigned NUM_SIGS   = 8
) (
    input logic                                      clk_i,
    input logic                                      rst_ni,
    input logic                                      psel_i,
    input logic                                      penable_i,
    input logic                                      pwrite_i,
    input logic     [OBL_APB_ADDR_W-1:0]             paddr_i,
    input logic     [    OBL_WORD_W-1:0]             pwdata_i,
    input logic     [               3:0]             pstrb_i,
    input logic     [               2:0]             pprot_i,
    input logic     [    OBL_WORD_W-1:0]             prdata_o,
    input logic                                      pready_o,
    input logic                                      pslverr_o,
    input logic                                      irq_o,
    input logic     [   OBL_NUM_IRQ-1:0]             irq_status_q,
    input logic     [   OBL_NUM_IRQ-1:0]             irq_enable_q,
    input logic     [   OBL_NUM_IRQ-1:0]             irq_set,
    input logic     [    OBL_WORD_W-1:0]             count_q     [3],
    input logic     [               2:0]             count_inc,
    input logic                                      start,
    input logic                                      abort,
    input logic                                      busy,
    input logic                                      done,
    input obl_cfg_t                                  cfg_value,
    input logic     [        RING_W-1:0]             seed,
    input logic     [    NUM_CHAINS-1:0]             mask,
    input logic     [      NUM_SIGS-1:0][MISR_W-1:0] sigs
);

  localparam int unsigned NUM_COUNTS = 3;
  localparam int unsigned MAX_WAITS = 4;

  // Ends of the table regions
  localparam logic [OBL_APB_ADDR_W-1:0] SEED_END = OBL_REG_SEED + 12'h010;
  localparam logic [OBL_APB_ADDR_W-1:0] MASK_END = OBL_REG_MASK + 12'(4 * OBL_MAX_CHAINS / 32);
  localparam logic [OBL_APB_ADDR_W-1:0] EXP_SIG_END = OBL_REG_EXP_SIG + 12'(16 * OBL_MAX_SIGS);

  // Tell whether a byte address lies in a CFG region
  function automatic logic cfg_addr(logic [OBL_APB_ADDR_W-1:0] addr);
    return ((addr >= OBL_REG_CFG) && (addr <= OBL_REG_STREAM_TIMEOUT)) ||
        ((addr >= OBL_REG_SEED) && (addr < SEED_END)) || ((addr >= OBL_REG_MASK) && (addr < MASK_END)) ||
        ((addr >= OBL_REG_EXP_SIG) && (addr < EXP_SIG_END));
  endfunction

  // Hold PREADY low in reset
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  // Requester sequencing
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && pready_o |=> !penable_i);

  // Requester holds the transfer until PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o |=>
                   psel_i && penable_i && $stable(
      paddr_i
  ) && $stable(
      pwrite_i
  ) && $stable(
      pprot_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o && pwrite_i |=> $stable(
      pwdata_i
  ) && $stable(
      pstrb_i
  ));

  // Completer answers only in the access phase
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o |-> psel_i && penable_i);
  assert property (@(posedge clk_i) pslverr_o |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o |-> prdata_o == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pwrite_i |-> prdata_o == '0);

  // Address rules that need no decode
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && (paddr_i[1:0] != 2'b00) |-> pslverr_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pwrite_i && !pprot_i[0] |-> pslverr_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && (paddr_i >= EXP_SIG_END) |-> pslverr_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pwrite_i && busy && cfg_addr(
      paddr_i
  ) |-> pslverr_o);

  // Count the wait states of a transfer whose setup cycle came out of reset
  logic       setup_seen_q;
  logic [2:0] waits_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      setup_seen_q <= 1'b0;
      waits_q      <= '0;
    end else if (psel_i && !penable_i) begin
      setup_seen_q <= 1'b1;
      waits_q      <= '0;
    end else if (pready_o) begin
      setup_seen_q <= 1'b0;
      waits_q      <= '0;
    end else if (psel_i && penable_i && (waits_q != '1)) begin
      waits_q <= waits_q + 1'b1;
    end
  end

  // Take exactly one wait state
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && setup_seen_q &&
                   (waits_q == 3'd1) |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && setup_seen_q |-> waits_q == 3'd1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && (32'(waits_q) == MAX_WAITS) |->
                   pready_o);

  // Interrupt follows status and enable
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  // Find a completed error-free write on the bus
  logic write_done;

  assign write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;

  // Keep the previous cycle
  logic                                   past_valid_q;
  logic                                   start_expect_q;
  logic                                   abort_expect_q;
  logic     [OBL_NUM_IRQ-1:0]             irq_set_q;
  logic     [OBL_NUM_IRQ-1:0]             irq_clear_q;
  logic     [OBL_NUM_IRQ-1:0]             irq_status_prev_q;
  logic                                   busy_q;
  logic                                   cfg_write_q;
  obl_cfg_t                               cfg_prev_q;
  logic     [     RING_W-1:0]             seed_prev_q;
  logic     [ NUM_CHAINS-1:0]             mask_prev_q;
  logic     [   NUM_SIGS-1:0][MISR_W-1:0] sigs_prev_q;

  always_ff @(posedge clk_i) begin
    past_valid_q      <= rst_ni;
    start_expect_q    <= write_done && (paddr_i == OBL_REG_CTRL) && pstrb_i[0] && pwdata_i[0];
    abort_expect_q    <= write_done && (paddr_i == OBL_REG_CTRL) && pstrb_i[0] && pwdata_i[1];
    irq_set_q         <= irq_set;
    irq_clear_q       <= (write_done && (paddr_i == OBL_REG_IRQ_STATUS) && pstrb_i[0]) ? pwdata_i[OBL_NUM_IRQ-1:0] : '0;
    irq_status_prev_q <= irq_status_q;
    busy_q            <= busy;
    cfg_write_q       <= write_done && cfg_addr(paddr_i);
    cfg_prev_q        <= cfg_value;
    seed_prev_q       <= seed;
    mask_prev_q       <= mask;
    sigs_prev_q       <= sigs;
  end

  // Command strobes follow exactly the CTRL writes, one cycle later
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> start == start_expect_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |-> abort == abort_expect_q);

  // A W1C clear acts on strobed bits only, and a set wins over it
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |->
                   irq_status_q == ((irq_status_prev_q & ~irq_clear_q) | irq_set_q));

  // Result bits are set only by the done strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) !done |-> irq_set == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(irq_set));

  // Configuration changes only by an accepted write, never while busy
  logic cfg_stable;

  assign cfg_stable = (cfg_value == cfg_prev_q) && (seed == seed_prev_q) && (mask == mask_prev_q) &&
      (sigs == sigs_prev_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && busy_q |-> cfg_stable);
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !cfg_write_q |-> cfg_stable);

  // Counters saturate, and a clear that meets an increment leaves 1
  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic                  clear;
    logic [OBL_WORD_W-1:0] count;
    logic                  clear_q;
    logic [OBL_WORD_W-1:0] count_prev_q;
    logic                  inc_q;

    assign clear = write_done && (paddr_i == OBL_REG_SESSIONS + OBL_APB_ADDR_W'(4 * i)) && (pstrb_i != '0);
    assign count = count_q[i];

    always_ff @(posedge clk_i) begin
      clear_q      <= clear;
      count_prev_q <= count;
      inc_q        <= count_inc[i];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && clear_q |-> count == 32'(inc_q));
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !clear_q && (count_prev_q == '1) |->
                     count == '1);
    assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && !clear_q && (count_prev_q != '1) |->
                     count == count_prev_q + 32'(inc_q));

    // Exercise saturation and a clear meeting an increment
    cover property (@(posedge clk_i) disable iff (!rst_ni) count_inc[i] && (count == '1));
    cover property (@(posedge clk_i) disable iff (!rst_ni) count_inc[i] && clear);
  end

  // Exercise errors, refusals, commands and back-to-back transfers
  cover property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o && pwrite_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) pslverr_o && !pwrite_i);
  cover property (@(posedge clk_i) disable iff (!rst_ni) pready_o && pwrite_i && busy && cfg_addr(paddr_i));
  cover property (@(posedge clk_i) disable iff (!rst_ni) start);
  cover property (@(posedge clk_i) disable iff (!rst_ni) abort);
  cover property (@(posedge clk_i) disable iff (!rst_ni) write_done && (paddr_i == OBL_REG_IRQ_STATUS) &&
                  ((pwdata_i[OBL_NUM_IRQ-1:0] & irq_set) != '0));
  cover property (@(posedge clk_i) disable iff (!rst_ni) irq_o);
  cover property (@(posedge clk_i) pready_o ##1 (psel_i && !penable_i));

endmodule

bind obm_lbist_apb obm_lbist_apb_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .RING_W    (RING_W),
    .MISR_W    (MISR_W),
    .NUM_SIGS  (NUM_SIGS)
) u_apb_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .psel_i      (psel_i),
    .penable_i   (penable_i),
    .pwrite_i    (pwrite_i),
    .paddr_i     (paddr_i),
    .pwdata_i    (pwdata_i),
    .pstrb_i     (pstrb_i),
    .pprot_i     (pprot_i),
    .prdata_o    (prdata_o),
    .pready_o    (pready_o),
    .pslverr_o   (pslverr_o),
    .irq_o       (irq_o),
    .irq_status_q(irq_status_q),
    .irq_enable_q(irq_enable_q),
    .irq_set     (irq_set),
    .count_q     (count_q),
    .count_inc   (count_inc),
    .start       (ctl.start),
    .abort       (ctl.abort),
    .busy        (ctl.busy),
    .done        (ctl.done),
    .cfg_value   (cfg.cfg),
    .seed        (cfg.seed),
    .mask        (cfg.mask),
    .sigs        (cfg.sigs)
);
