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

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SETUP,
    ST_STROBE,
    ST_ACK
  } state_e;

  state_e               state_q;
  logic                 so_q;
  logic                 shift_q;
  logic                 capture_q;
  logic                 update_q;
  logic                 ack_q;
  logic                 bit_out_q;
  logic   [SINCE_W-1:0] since_q;
  logic                 pace_ok;

  // A strobe raised next cycle lands at least CHAIN_DIV cycles after the last one of any kind,
  // so a capture or update feeds the next shift across the same multicycle hop as a shift
  assign pace_ok = (32'(since_q) + 1 >= CHAIN_DIV);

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

  // Sequence one operation
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      state_q   <= ST_IDLE;
      so_q      <= 1'b0;
      shift_q   <= 1'b0;
      capture_q <= 1'b0;
      update_q  <= 1'b0;
      ack_q     <= 1'b0;
      bit_out_q <= 1'b0;
    end else begin
      ack_q <= 1'b0;
      unique case (state_q)
        ST_IDLE: begin
          if (op.req) begin
            if (op.op == OBR_CHAIN_SHIFT) begin
              so_q <= op.bit_in;
            end
            state_q <= ST_SETUP;
          end
        end

        // Hold the data bit for a cycle ahead of the strobe, and pace every strobe
        ST_SETUP: begin
          if (pace_ok) begin
            shift_q   <= op.op == OBR_CHAIN_SHIFT;
            capture_q <= op.op == OBR_CHAIN_CAPTURE;
            update_q  <= op.op == OBR_CHAIN_UPDATE;
            state_q   <= ST_STROBE;
          end
        end

        ST_STROBE: begin
          shift_q   <= 1'b0;
          capture_q <= 1'b0;
          update_q  <= 1'b0;
          bit_out_q <= chain_si_i;
          ack_q     <= 1'b1;
          state_q   <= ST_ACK;
        end

        // The request of the acknowledged operation is still up in this cycle
        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  assign op.ack          = ack_q;
  assign op.bit_out      = bit_out_q;
  assign chain_so_o      = so_q;
  assign chain_shift_o   = shift_q;
  assign chain_capture_o = capture_q;
  assign chain_update_o  = update_q;

endmodule
