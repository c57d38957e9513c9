// Repair register file checks

module obm_repair_apb_chk
  import obm_repair_pkg::*;
(
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                      psel_i,
    input logic                      penable_i,
    input logic                      pwrite_i,
    input logic [OBR_APB_ADDR_W-1:0] paddr_i,
    input logic [              31:0] pwdata_i,
    input logic [               3:0] pstrb_i,
    input logic [               2:0] pprot_i,
    input logic [              31:0] prdata_o,
    input logic                      pready_o,
    input logic                      pslverr_o,
    input logic                      irq_o,
    input logic [   OBR_NUM_IRQ-1:0] irq_status_q,
    input logic [   OBR_NUM_IRQ-1:0] irq_enable_q,
    input logic [   OBR_NUM_IRQ-1:0] irq_set,
    input logic [              31:0] err_status_q,
    input logic [              31:0] err_set,
    input logic                      unlocked_q,
    input logic [              31:0] count_q     [6],
    input logic [               5:0] count_inc,
    input logic [               2:0] cmd_q,
    input logic                      tbl_req,
    input logic                      tbl_we,
    input logic                      tbl_gnt
);

  localparam int unsigned MAX_WAITS = 4;
  localparam int unsigned NUM_COUNTS = 6;

  // Byte addresses named by the rules below
  localparam logic [OBR_APB_ADDR_W-1:0] ADDR_CMD = 13'h014;
  localparam logic [OBR_APB_ADDR_W-1:0] ADDR_UNLOCK = 13'h018;
  localparam logic [OBR_APB_ADDR_W-1:0] ADDR_COUNT_FIRST = 13'h030;

  // Hold PREADY low in reset
  assert property (@(posedge clk_i) !rst_ni |-> !pready_o);

  // Requester sequencing
  assert property (@(posedge clk_i) disable iff (!rst_ni) penable_i |-> psel_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && !penable_i |=> psel_i && penable_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && pready_o |=> !penable_i);

  // Requester holds the transfer until PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && !pready_o |=> psel_i && penable_i &&
                   $stable(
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

  // Count the wait states of a transfer whose setup cycle came out of reset
  logic       setup_seen_q;
  logic [2:0] waits_q;
  logic       window_read;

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

  assign window_read = paddr_i[OBR_APB_ADDR_W-1] && !pwrite_i && !pslverr_o;

  // Bound the wait states
  assert property (@(posedge clk_i) disable iff (!rst_ni) psel_i && penable_i && setup_seen_q &&
                   (32'(waits_q) == MAX_WAITS) |-> pready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && setup_seen_q && !window_read |-> waits_q == 3'd1);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pready_o && setup_seen_q && window_read |-> waits_q >= 3'd2);

  // Interrupt follows status and enable
  assert property (@(posedge clk_i) disable iff (!rst_ni) irq_o == |(irq_status_q & irq_enable_q));

  // One command strobe at a time, in the completing cycle of a write
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(cmd_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_q != '0 |-> pready_o && pwrite_i && !pslverr_o &&
                   pstrb_i == 4'hF);

  // Find a completed error-free write on the bus
  logic write_done;

  assign write_done = psel_i && penable_i && pready_o && pwrite_i && !pslverr_o;

  // Keep the previous cycle
  logic                   past_valid_q;
  logic [OBR_NUM_IRQ-1:0] irq_set_q;
  logic [           31:0] err_set_q;
  logic                   unlock_write_q;
  logic                   key_q;
  logic                   cmd_write_q;

  always_ff @(posedge clk_i) begin
    past_valid_q   <= rst_ni;
    irq_set_q      <= irq_set;
    err_set_q      <= err_set;
    unlock_write_q <= write_done && (paddr_i == ADDR_UNLOCK) && (pstrb_i == 4'hF);
    key_q          <= (pwdata_i == OBR_UNLOCK_KEY);
    cmd_write_q    <= write_done && (paddr_i == ADDR_CMD);
  end

  // A set wins over a W1C clear of the same bit
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q |->
                   ((irq_status_q & irq_set_q) == irq_set_q) && ((err_status_q & err_set_q) == err_set_q));

  // The key arms the unlock with every strobe, and any CMD write disarms it
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && unlock_write_q |-> unlocked_q == key_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) past_valid_q && cmd_write_q |-> !unlocked_q);

  // Counters saturate, and a clear that meets an increment leaves 1
  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic        clear;
    logic [31:0] count;
    logic        clear_q;
    logic [31:0] count_prev_q;
    logic        inc_q;

    assign clear = write_done && (paddr_i == ADDR_COUNT_FIRST + OBR_APB_ADDR_W'(4 * i)) && (pstrb_i != '0);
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
  end

  // The window only reads, and holds a request until granted
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_req |-> !tbl_we);
  assert property (@(posedge clk_i) disable iff (!rst_ni) tbl_req && !tbl_gnt |=> tbl_req);

  // Exercise errors, window waits and back-to-back transfers
  cover property (@(posedge clk_i) pslverr_o && pwrite_i);
  cover property (@(posedge clk_i) pslverr_o && !pwrite_i);
  cover property (@(posedge clk_i) pready_o && window_read && waits_q == 3'd3);
  cover property (@(posedge clk_i) pready_o ##1 (psel_i && !penable_i));

endmodule

bind obm_repair_apb obm_repair_apb_chk u_apb_chk (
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
    .err_status_q(err_status_q),
    .err_set     (err_set),
    .unlocked_q  (unlocked_q),
    .count_q     (count_q),
    .count_inc   (count_inc),
    .cmd_q       (cmd_q),
    .tbl_req     (tbl.req),
    .tbl_we      (tbl.we),
    .tbl_gnt     (tbl.gnt)
);
