// Fuse controller checks at the macro pins

module obm_fuse_ctrl_chk
  import obm_repair_pkg::*;
#(
    parameter  int unsigned FUSE_WORDS = 256,
    localparam int unsigned FAW        = obr_log2(FUSE_WORDS)
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input logic                                  op_req,
    input obr_fuse_op_e                          op_op,
    input logic             [           FAW-1:0] op_word,
    input obr_record_t                           op_record,
    input logic                                  op_done,
    input obr_fuse_result_e                      op_result,
    input logic             [               7:0] read_time,
    input logic             [               7:0] setup_time,
    input logic             [              15:0] pulse_time,
    input logic             [               7:0] hold_time,
    input logic             [               7:0] gap_time,
    input logic                                  pgm_allow_i,
    input logic             [           FAW-1:0] fuse_addr_o,
    input logic                                  fuse_read_o,
    input logic                                  fuse_pgm_o,
    input logic             [OBR_FUSE_BIT_W-1:0] fuse_bit_o,
    input logic                                  fuse_supply_o
);

  localparam int unsigned COUNT_W = 17;

  function automatic logic [COUNT_W-1:0] at_least_one(logic [COUNT_W-1:0] value);
    return (value == '0) ? COUNT_W'(1) : value;
  endfunction

  // Pin and operation history
  logic                              read_q;
  logic                              pgm_q;
  logic                              supply_q;
  logic         [           FAW-1:0] addr_q;
  logic         [OBR_FUSE_BIT_W-1:0] bit_q;
  logic         [       COUNT_W-1:0] read_width;
  logic         [       COUNT_W-1:0] setup_width;
  logic         [       COUNT_W-1:0] pulse_width;
  logic         [       COUNT_W-1:0] hold_width;
  logic         [       COUNT_W-1:0] gap_width;
  logic         [       COUNT_W-1:0] read_width_prev_q;
  logic         [       COUNT_W-1:0] setup_width_q;
  logic         [       COUNT_W-1:0] pulse_width_q;
  logic         [       COUNT_W-1:0] hold_width_q;
  logic         [       COUNT_W-1:0] gap_width_prev_q;
  logic                              allow_q;
  logic                              allow_2q;
  logic                              done_q;
  logic                              pending_q;
  obr_fuse_op_e                      op_q;
  logic         [           FAW-1:0] word_q;
  obr_record_t                       record_q;

  // Window state
  logic         [       COUNT_W-1:0] read_width_q;
  logic         [       COUNT_W-1:0] read_high_q;
  logic         [       COUNT_W-1:0] setup_need_q;
  logic         [       COUNT_W-1:0] pulse_need_q;
  logic         [       COUNT_W-1:0] hold_need_q;
  logic         [       COUNT_W-1:0] gap_width_q;
  logic         [       COUNT_W-1:0] supply_high_q;
  logic         [       COUNT_W-1:0] pgm_high_q;
  logic         [       COUNT_W-1:0] hold_q;
  logic                              pgm_seen_q;
  logic         [       COUNT_W-1:0] low_q;
  logic         [       COUNT_W-1:0] gap_need_q;

  logic                              read_rise;
  logic                              read_fall;
  logic                              supply_rise;
  logic                              supply_fall;
  logic                              pgm_rise;
  logic                              pgm_fall;

  assign read_rise   = fuse_read_o && !read_q;
  assign read_fall   = !fuse_read_o && read_q;
  assign supply_rise = fuse_supply_o && !supply_q;
  assign supply_fall = !fuse_supply_o && supply_q;
  assign pgm_rise    = fuse_pgm_o && !pgm_q;
  assign pgm_fall    = !fuse_pgm_o && pgm_q;

  // Timing in force, a zero field acts as one
  assign read_width  = at_least_one(COUNT_W'(read_time));
  assign setup_width = at_least_one(COUNT_W'(setup_time));
  assign pulse_width = at_least_one(COUNT_W'(pulse_time));
  assign hold_width  = at_least_one(COUNT_W'(hold_time));
  assign gap_width   = at_least_one(COUNT_W'(gap_time));

  // Keep the previous cycle
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_q    <= 1'b0;
      pgm_q     <= 1'b0;
      supply_q  <= 1'b0;
      allow_q   <= 1'b0;
      allow_2q  <= 1'b0;
      done_q    <= 1'b0;
      pending_q <= 1'b0;
    end else begin
      read_q    <= fuse_read_o;
      pgm_q     <= fuse_pgm_o;
      supply_q  <= fuse_supply_o;
      allow_q   <= pgm_allow_i;
      allow_2q  <= allow_q;
      done_q    <= op_done;
      pending_q <= op_req && !op_done;
    end
  end

  always_ff @(posedge clk_i) begin
    addr_q            <= fuse_addr_o;
    bit_q             <= fuse_bit_o;
    read_width_prev_q <= read_width;
    setup_width_q     <= setup_width;
    pulse_width_q     <= pulse_width;
    hold_width_q      <= hold_width;
    gap_width_prev_q  <= gap_width;
    op_q              <= op_op;
    word_q            <= op_word;
    record_q          <= op_record;
  end

  // Measure the windows, with the timing taken in the cycle before a strobe or supply rises
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      read_width_q  <= '0;
      read_high_q   <= '0;
      setup_need_q  <= '0;
      pulse_need_q  <= '0;
      hold_need_q   <= '0;
      gap_width_q   <= '0;
      supply_high_q <= '0;
      pgm_high_q    <= '0;
      hold_q        <= '0;
      pgm_seen_q    <= 1'b0;
      low_q         <= '1;
      gap_need_q    <= '0;
    end else begin
      if (read_rise) begin
        read_width_q <= read_width_prev_q;
      end
      read_high_q <= fuse_read_o ? read_high_q + 1'b1 : '0;

      if (supply_rise) begin
        setup_need_q <= setup_width_q;
        pulse_need_q <= pulse_width_q;
        hold_need_q  <= hold_width_q;
        gap_width_q  <= gap_width_prev_q;
      end
      supply_high_q <= fuse_supply_o ? supply_high_q + 1'b1 : '0;
      pgm_high_q    <= fuse_pgm_o ? pgm_high_q + 1'b1 : '0;
      hold_q        <= (fuse_supply_o && !fuse_pgm_o && pgm_seen_q) ? hold_q + 1'b1 : '0;
      if (supply_rise) begin
        pgm_seen_q <= 1'b0;
      end else if (pgm_rise) begin
        pgm_seen_q <= 1'b1;
      end

      if (fuse_supply_o) begin
        low_q <= '0;
      end else if (low_q != '1) begin
        low_q <= low_q + 1'b1;
      end
      if (supply_fall) begin
        gap_need_q <= gap_width_q;
      end
    end
  end

  // Read strobe
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_read_o |-> !fuse_supply_o)
  else $error("obm_fuse_ctrl: read strobe with the supply on");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_fall |-> read_high_q == read_width_q)
  else
    $error("obm_fuse_ctrl: read strobe %0d cycles wide, %0d expected", read_high_q, read_width_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_read_o |-> read_high_q < read_width_q || read_rise)
  else $error("obm_fuse_ctrl: read strobe too wide");
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_read_o || read_q |-> fuse_addr_o == addr_q)
  else $error("obm_fuse_ctrl: read address not stable");
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_rise |-> low_q >= gap_need_q)
  else $error("obm_fuse_ctrl: read strobe %0d cycles after the supply fell", low_q);

  // Program pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_pgm_o |-> fuse_supply_o)
  else $error("obm_fuse_ctrl: program strobe without the supply");
  assert property (@(posedge clk_i) disable iff (!rst_ni) supply_rise |-> low_q >= gap_need_q)
  else $error("obm_fuse_ctrl: supply rose %0d cycles after it fell", low_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pgm_rise |-> !supply_rise && !pgm_seen_q && supply_high_q == setup_need_q)
  else $error("obm_fuse_ctrl: program strobe %0d cycles after the supply", supply_high_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pgm_fall |-> pgm_high_q == pulse_need_q)
  else $error("obm_fuse_ctrl: program strobe %0d cycles wide", pgm_high_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fuse_pgm_o |-> pgm_high_q < pulse_need_q)
  else $error("obm_fuse_ctrl: program strobe too wide");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      supply_fall |-> pgm_seen_q && hold_q == hold_need_q)
  else $error("obm_fuse_ctrl: supply fell %0d cycles after the program strobe", hold_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_supply_o && !fuse_pgm_o && pgm_seen_q && !supply_rise |-> hold_q < hold_need_q)
  else $error("obm_fuse_ctrl: supply hold too long");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_supply_o && !fuse_pgm_o && !pgm_seen_q |->
      supply_high_q < setup_need_q || supply_rise)
  else $error("obm_fuse_ctrl: supply setup too long");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_supply_o || supply_q |-> fuse_addr_o == addr_q && fuse_bit_o == bit_q)
  else $error("obm_fuse_ctrl: program address or bit not stable");

  // Strobes and supply only on the word of the operation
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      fuse_read_o || fuse_supply_o |-> op_req && fuse_addr_o == op_word)
  else $error("obm_fuse_ctrl: strobe or supply on word %0d, not the requested word", fuse_addr_o);

  // Check the pins in reset as well, because a pulse under way must end as the reset falls
  assert property (@(posedge clk_i) !rst_ni |-> !fuse_read_o && !fuse_pgm_o && !fuse_supply_o)
  else $error("obm_fuse_ctrl: strobe or supply high in reset");

  // Pulses only for a program operation with the chip's consent
  assert property (@(posedge clk_i) disable iff (!rst_ni) supply_rise |-> op_req && op_op == OBR_FUSE_PROGRAM)
  else $error("obm_fuse_ctrl: pulse outside a program operation");
  assert property (@(posedge clk_i) disable iff (!rst_ni) supply_rise |-> allow_2q)
  else $error("obm_fuse_ctrl: pulse without pgm_allow_i");
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_done && op_result == OBR_FRES_DENIED |-> !allow_q)
  else $error("obm_fuse_ctrl: denied with pgm_allow_i high");

  // Operation handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_done |-> op_req)
  else $error("obm_fuse_ctrl: done without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_done |-> !done_q)
  else $error("obm_fuse_ctrl: done longer than one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      pending_q |-> op_req && op_op == op_q && op_word == word_q && op_record == record_q)
  else $error("obm_fuse_ctrl: operation changed before done");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_done && op_op == OBR_FUSE_READ |-> op_result inside {OBR_FRES_BLANK, OBR_FRES_UNCOMMITTED,
                                                              OBR_FRES_UNCORRECTABLE, OBR_FRES_RECORD})
  else $error("obm_fuse_ctrl: read ended with a program result");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      op_done && op_op == OBR_FUSE_PROGRAM |-> op_result inside {OBR_FRES_OK, OBR_FRES_VERIFY_FAIL,
                                                                 OBR_FRES_NOT_BLANK, OBR_FRES_DENIED})
  else $error("obm_fuse_ctrl: program ended with a read result");

  // Exercise retries and refusals
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_done && op_result == OBR_FRES_VERIFY_FAIL);
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_done && op_result == OBR_FRES_DENIED);
  cover property (@(posedge clk_i) disable iff (!rst_ni) op_done && op_result == OBR_FRES_OK);

endmodule

bind obm_fuse_ctrl obm_fuse_ctrl_chk #(
    .FUSE_WORDS(FUSE_WORDS)
) u_fuse_ctrl_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .op_req       (op.req),
    .op_op        (op.op),
    .op_word      (op.word),
    .op_record    (op.record),
    .op_done      (op.done),
    .op_result    (op.result),
    .read_time    (ctl.timing.read),
    .setup_time   (ctl.timing.setup),
    .pulse_time   (ctl.timing.pulse),
    .hold_time    (ctl.timing.hold),
    .gap_time     (ctl.timing.gap),
    .pgm_allow_i  (pgm_allow_i),
    .fuse_addr_o  (fuse_addr_o),
    .fuse_read_o  (fuse_read_o),
    .fuse_pgm_o   (fuse_pgm_o),
    .fuse_bit_o   (fuse_bit_o),
    .fuse_supply_o(fuse_supply_o)
);
