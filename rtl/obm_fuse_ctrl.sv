// Fuse macro controller

module obm_fuse_ctrl
  import obm_repair_pkg::*;
#(
    parameter  int unsigned FUSE_WORDS = 256,
    localparam int unsigned FAW        = obr_log2(FUSE_WORDS)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
           obm_repair_fuse_if.fuse                      op,
           obm_repair_ctl_if.fuse                       ctl,
    input  logic                                        pgm_allow_i,
    output logic                   [           FAW-1:0] fuse_addr_o,
    output logic                                        fuse_read_o,
    input  logic                   [    OBR_FUSE_W-1:0] fuse_rdata_i,
    output logic                                        fuse_pgm_o,
    output logic                   [OBR_FUSE_BIT_W-1:0] fuse_bit_o,
    output logic                                        fuse_supply_o
);

  localparam int unsigned COUNT_W = 16;
  localparam int unsigned GAP_W = 8;
  localparam int unsigned ROUND_W = 4;
  localparam int unsigned CODE_W = OBR_DATA_W + OBR_CHECK_W;
  localparam logic [OBR_FUSE_W-1:0] CODE_MASK = OBR_FUSE_W'((64'd1 << CODE_W) - 1);
  localparam logic [OBR_FUSE_W-1:0] COMMIT_MASK = ~CODE_MASK;

  typedef enum logic [3:0] {
    PH_IDLE,
    PH_LAUNCH,
    PH_READ_ADDR,
    PH_READ_STROBE,
    PH_READ_TAIL,
    PH_PULSE_ADDR,
    PH_PULSE_SETUP,
    PH_PULSE_STROBE,
    PH_PULSE_HOLD,
    PH_PULSE_TAIL
  } phase_e;

  typedef enum logic [2:0] {
    STEP_READ,
    STEP_BLANK,
    STEP_DATA,
    STEP_DATA_VERIFY,
    STEP_COMMIT,
    STEP_COMMIT_VERIFY
  } step_e;

  // Zero timing fields act as one
  function automatic logic [COUNT_W-1:0] at_least_one(logic [COUNT_W-1:0] value);
    return (value == '0) ? COUNT_W'(1) : value;
  endfunction

  phase_e                                phase_q;
  step_e                                 step_q;
  logic             [    OBR_FUSE_W-1:0] target_q;
  logic             [    OBR_FUSE_W-1:0] todo_q;
  logic             [       ROUND_W-1:0] round_q;
  logic             [       COUNT_W-1:0] count_q;
  logic             [         GAP_W-1:0] gap_q;
  logic             [       ROUND_W-1:0] retry_q;
  logic             [       COUNT_W-1:0] pulse_q;
  logic             [         GAP_W-1:0] hold_q;
  logic             [         GAP_W-1:0] gap_width_q;
  obr_fuse_word_t                        raw_q;

  logic             [           FAW-1:0] addr_q;
  logic             [OBR_FUSE_BIT_W-1:0] bit_q;
  logic                                  read_q;
  logic                                  pgm_q;
  logic                                  supply_q;

  logic                                  done_q;
  obr_fuse_result_e                      result_q;
  obr_record_t                           data_q;
  logic                                  corrected_q;

  logic             [   OBR_CHECK_W-1:0] check;
  logic             [    OBR_DATA_W-1:0] decoded;
  logic                                  decode_corrected;
  logic                                  decode_uncorrectable;
  obr_fuse_result_e                      read_result;
  logic             [    OBR_FUSE_W-1:0] pending;
  logic             [OBR_FUSE_BIT_W-1:0] pending_bit          [OBR_FUSE_W];
  logic             [OBR_FUSE_BIT_W-1:0] next_bit;
  logic                                  gap_ready;
  logic                                  read_step;
  logic                                  code_match;
  logic                                  retry_left;

  // Encode the record to program
  obm_repair_secded_enc u_enc (
      .data_i (op.record),
      .check_o(check)
  );

  // Decode the last word read
  obm_repair_secded_dec u_dec (
      .word_i         ({raw_q.check, raw_q.record}),
      .data_o         (decoded),
      .corrected_o    (decode_corrected),
      .uncorrectable_o(decode_uncorrectable)
  );

  // Classify the last word read
  always_comb begin
    if (raw_q == '0) begin
      read_result = OBR_FRES_BLANK;
    end else if (raw_q.commit == '0) begin
      read_result = OBR_FRES_UNCOMMITTED;
    end else if (decode_uncorrectable) begin
      read_result = OBR_FRES_UNCORRECTABLE;
    end else begin
      read_result = OBR_FRES_RECORD;
    end
  end

  // Pick the lowest bit left to pulse, as a tree of pairs
  always_comb begin
    pending = todo_q;
    for (int unsigned node = 0; node < OBR_FUSE_W; node++) begin
      pending_bit[node] = '0;
    end
    for (int unsigned level = 0; level < OBR_FUSE_BIT_W; level++) begin
      for (int unsigned node = 0; node < (OBR_FUSE_W >> (level + 1)); node++) begin
        pending_bit[node] = pending[2*node] ? pending_bit[2*node]
                                            : (pending_bit[2*node+1] | OBR_FUSE_BIT_W'(1 << level));
        pending[node] = pending[2*node] || pending[2*node+1];
      end
    end
    next_bit = pending_bit[0];
  end

  // A strobe or supply rises two cycles after gap_q is at most one, so the gap is kept
  assign gap_ready  = (gap_q <= GAP_W'(1));
  assign read_step  = (step_q != STEP_DATA) && (step_q != STEP_COMMIT);
  assign code_match = ((raw_q ^ target_q) & CODE_MASK) == '0;
  assign retry_left = (COUNT_W'(round_q) < COUNT_W'(retry_q));

  // Sequence reads, pulses and verify rounds
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q     <= PH_IDLE;
      step_q      <= STEP_READ;
      todo_q      <= '0;
      round_q     <= '0;
      count_q     <= '0;
      gap_q       <= '0;
      addr_q      <= '0;
      bit_q       <= '0;
      read_q      <= 1'b0;
      pgm_q       <= 1'b0;
      supply_q    <= 1'b0;
      done_q      <= 1'b0;
      result_q    <= OBR_FRES_BLANK;
      corrected_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      case (phase_q)
        // Start with a read of the word
        PH_IDLE: begin
          if (op.req && !done_q) begin
            addr_q  <= op.word;
            round_q <= '0;
            step_q  <= (op.op == OBR_FUSE_PROGRAM) ? STEP_BLANK : STEP_READ;
            phase_q <= gap_ready ? PH_READ_ADDR : PH_LAUNCH;
          end
        end

        // Wait out the gap, then read or pulse the next bit
        PH_LAUNCH: begin
          if (read_step) begin
            if (gap_ready) begin
              phase_q <= PH_READ_ADDR;
            end
          end else if (todo_q == '0) begin
            step_q <= (step_q == STEP_DATA) ? STEP_DATA_VERIFY : STEP_COMMIT_VERIFY;
            if (gap_ready) begin
              phase_q <= PH_READ_ADDR;
            end
          end else if (gap_ready) begin
            if (pgm_allow_i) begin
              bit_q   <= next_bit;
              todo_q  <= todo_q & ~(OBR_FUSE_W'(1) << next_bit);
              phase_q <= PH_PULSE_ADDR;
            end else begin
              result_q    <= OBR_FRES_DENIED;
              corrected_q <= 1'b0;
              done_q      <= 1'b1;
              phase_q     <= PH_IDLE;
            end
          end
        end

        // Read strobe
        PH_READ_ADDR: begin
          count_q <= at_least_one(COUNT_W'(ctl.timing.read));
          read_q  <= 1'b1;
          phase_q <= PH_READ_STROBE;
        end

        PH_READ_STROBE: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            read_q  <= 1'b0;
            phase_q <= PH_READ_TAIL;
          end
        end

        // Judge the word read
        PH_READ_TAIL: begin
          phase_q <= PH_LAUNCH;
          unique case (step_q)
            STEP_BLANK: begin
              if (raw_q != '0) begin
                result_q <= OBR_FRES_NOT_BLANK;
                done_q   <= 1'b1;
                phase_q  <= PH_IDLE;
              end else begin
                step_q <= STEP_DATA;
                todo_q <= target_q & CODE_MASK;
              end
            end

            STEP_DATA_VERIFY: begin
              if (code_match) begin
                step_q  <= STEP_COMMIT;
                todo_q  <= COMMIT_MASK;
                round_q <= '0;
              end else if (retry_left) begin
                step_q  <= STEP_DATA;
                todo_q  <= target_q & ~OBR_FUSE_W'(raw_q) & CODE_MASK;
                round_q <= round_q + 1'b1;
              end else begin
                result_q <= OBR_FRES_VERIFY_FAIL;
                done_q   <= 1'b1;
                phase_q  <= PH_IDLE;
              end
            end

            STEP_COMMIT_VERIFY: begin
              if (raw_q.commit != '0) begin
                result_q <= OBR_FRES_OK;
                done_q   <= 1'b1;
                phase_q  <= PH_IDLE;
              end else if (retry_left) begin
                step_q  <= STEP_COMMIT;
                todo_q  <= COMMIT_MASK;
                round_q <= round_q + 1'b1;
              end else begin
                result_q <= OBR_FRES_VERIFY_FAIL;
                done_q   <= 1'b1;
                phase_q  <= PH_IDLE;
              end
            end

            default: begin
              result_q <= read_result;
              done_q   <= 1'b1;
              phase_q  <= PH_IDLE;
            end
          endcase
          corrected_q <= decode_corrected && (raw_q.commit != '0);
        end

        // Program pulse
        PH_PULSE_ADDR: begin
          count_q  <= at_least_one(COUNT_W'(ctl.timing.setup));
          supply_q <= 1'b1;
          phase_q  <= PH_PULSE_SETUP;
        end

        PH_PULSE_SETUP: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            count_q <= at_least_one(pulse_q);
            pgm_q   <= 1'b1;
            phase_q <= PH_PULSE_STROBE;
          end
        end

        PH_PULSE_STROBE: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            count_q <= at_least_one(COUNT_W'(hold_q));
            pgm_q   <= 1'b0;
            phase_q <= PH_PULSE_HOLD;
          end
        end

        PH_PULSE_HOLD: begin
          count_q <= count_q - 1'b1;
          if (count_q == COUNT_W'(1)) begin
            gap_q    <= GAP_W'(at_least_one(COUNT_W'(gap_width_q)) - 1'b1);
            supply_q <= 1'b0;
            phase_q  <= PH_PULSE_TAIL;
          end
        end

        PH_PULSE_TAIL: begin
          phase_q <= PH_LAUNCH;
        end

        default: begin
          phase_q <= PH_IDLE;
        end
      endcase
    end
  end

  // Take the timing as a read or pulse starts
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_READ_ADDR) begin
      retry_q <= ctl.timing.retry;
    end
    if (phase_q == PH_PULSE_ADDR) begin
      pulse_q     <= ctl.timing.pulse;
      hold_q      <= ctl.timing.hold;
      gap_width_q <= ctl.timing.gap;
    end
  end

  // Sample the word at the end of the last strobe cycle
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_READ_STROBE && count_q == COUNT_W'(1)) begin
      raw_q <= fuse_rdata_i;
    end
  end

  // Encode the record as the operation starts
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_IDLE && op.req && !done_q) begin
      target_q <= {~OBR_COMMIT_W'(0), check, op.record};
    end
  end

  // Hold the corrected record with the result
  always_ff @(posedge clk_i) begin
    if (phase_q == PH_READ_TAIL) begin
      data_q <= decoded;
    end
  end

  assign op.done = done_q;
  assign op.result = result_q;
  assign op.data = data_q;
  assign op.corrected = corrected_q;
  assign op.raw = raw_q;

  // Gate the strobes and the supply with the reset, so that random flop state at power-up
  // never reaches the macro before the first clock edge in reset
  assign fuse_addr_o = addr_q;
  assign fuse_read_o = read_q && rst_ni;
  assign fuse_pgm_o = pgm_q && rst_ni;
  assign fuse_bit_o = bit_q;
  assign fuse_supply_o = supply_q && rst_ni;

endmodule
