// Repair chain shifter

module obm_repair_chain
  import obm_repair_pkg::*;
#(
    parameter int unsigned CHAIN_DIV = 4
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
           obm_repair_chain_if.chain op,
    output logic                     chain_so_o,
    input  logic                     chain_si_i,
    output logic                     chain_shift_o,
    output logic                     chain_capture_o,
    output logic                     chain_update_o
);

  localparam int unsigned SINCE_W = obr_log2(CHAIN_DIV + 1);
  localparam logic [SINCE_W-1:0] SINCE_MAX = SINCE_W'(CHAIN_DIV);

  // At CHAIN_DIV 1 a request goes straight to its strobe, because the next data bit cannot be
  // set until the edge that ends the current shift
  localparam bit DIRECT = (CHAIN_DIV == 1);

  logic                        pend_q;
  obr_chain_op_e               pend_op_q;
  logic                        so_q;
  logic                        shift_q;
  logic                        capture_q;
  logic                        update_q;
  logic                        ack_q;
  logic                        bit_out_q;
  logic          [SINCE_W-1:0] since_q;
  logic                        pace_ok;
  logic                        take;
  logic                        fire;
  obr_chain_op_e               fire_op;

  // A strobe raised next cycle lands at least CHAIN_DIV cycles after the last one of any kind,
  // so a capture or update feeds the next shift across the same multicycle hop as a shift
  assign pace_ok = (32'(since_q) + 1 >= CHAIN_DIV);

  // Take a request while the pending register is free. The data bit goes out at once, and the
  // pending register frees only as the strobe rises, so the bit leads its strobe by a cycle.
  assign take    = op.req && (DIRECT || !pend_q);
  assign fire    = DIRECT ? take : pend_q && pace_ok;
  assign fire_op = DIRECT ? op.op : pend_op_q;

  // Count cycles since the last strobe
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      since_q <= SINCE_MAX;
    end else if (shift_q || capture_q || update_q) begin
      since_q <= SINCE_W'(1);
    end else if (since_q != SINCE_MAX) begin
      since_q <= since_q + 1'b1;
    end
  end

  // Hold the operation taken, then strobe it
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pend_q    <= 1'b0;
      so_q      <= 1'b0;
      shift_q   <= 1'b0;
      capture_q <= 1'b0;
      update_q  <= 1'b0;
      ack_q     <= 1'b0;
      bit_out_q <= 1'b0;
    end else begin
      if (take && op.op == OBR_CHAIN_SHIFT) begin
        so_q <= op.bit_in;
      end
      if (take && !DIRECT) begin
        pend_q <= 1'b1;
      end else if (fire) begin
        pend_q <= 1'b0;
      end
      shift_q <= fire && fire_op == OBR_CHAIN_SHIFT;
      capture_q <= fire && fire_op == OBR_CHAIN_CAPTURE;
      update_q <= fire && fire_op == OBR_CHAIN_UPDATE;

      // Sample the bit shifted out at the edge that ends the strobe
      ack_q <= shift_q || capture_q || update_q;
      if (shift_q) begin
        bit_out_q <= chain_si_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      pend_op_q <= op.op;
    end
  end

  assign op.gnt          = take;
  assign op.ack          = ack_q;
  assign op.bit_out      = bit_out_q;
  assign chain_so_o      = so_q;

  // Hold the strobes low in reset from power-up on. A segment leaves its own reset before the
  // block does, and a strobe flop that powers up high would otherwise update it.
  assign chain_shift_o   = shift_q && rst_ni;
  assign chain_capture_o = capture_q && rst_ni;
  assign chain_update_o  = update_q && rst_ni;

endmodule
