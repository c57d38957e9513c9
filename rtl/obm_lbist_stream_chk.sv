// Logic BIST pattern stream checks

module obm_lbist_stream_chk
  import obm_lbist_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 64,
    parameter int unsigned NUM_INPUTS = 8,
    parameter int unsigned COUNT_W    = 4,
    parameter int unsigned FIFO_DEPTH = 6
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic                     mode,
    input logic [OBL_PATTERN_W-1:0] patterns,
    input logic [              3:0] init_steps,
    input logic [  OBL_SHIFT_W-1:0] shift_len,
    input logic                     flush,
    input logic                     open,
    input logic                     header_error,
    input logic                     starved,
    input logic                     step,
    input logic                     want,
    input logic                     mask_next,
    input logic                     chan_valid,
    input logic [   NUM_INPUTS-1:0] chan_bits,
    input logic                     mask_valid,
    input logic                     pd_valid_i,
    input logic                     pd_ready_o,
    input logic [   OBL_WORD_W-1:0] pd_data_i,
    input logic                     error_q,
    input logic                     done_q,
    input logic                     record_end,
    input logic [      COUNT_W-1:0] fifo_count_q,
    input logic                     fifo_push,
    input logic                     fifo_pop,
    input logic [              1:0] queue_valid_q,
    input logic                     queue_wr_q,
    input logic                     queue_push,
    input logic                     mask_take
);

  localparam int unsigned MASK_WORDS = obl_words(NUM_CHAINS);
  localparam int unsigned LENGTH_W = 20;
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FIFO_DEPTH);

  logic                     take;
  logic [     LENGTH_W-1:0] data_words;
  logic [     LENGTH_W-1:0] word_q;
  logic [     LENGTH_W-1:0] length_q;
  logic [     LENGTH_W-1:0] length;
  logic [OBL_PATTERN_W-1:0] records_q;
  logic                     word_last;
  logic                     header_take;

  assign take = pd_valid_i && pd_ready_o;

  // Follow the records taken with the session's own record lengths
  assign data_words = ((LENGTH_W'(init_steps) + LENGTH_W'(shift_len)) * LENGTH_W'(NUM_INPUTS)
      + LENGTH_W'(OBL_WORD_W - 1)) >> obl_log2(OBL_WORD_W);
  assign header_take = take && (word_q == '0);
  assign length = header_take ? LENGTH_W'(1) + data_words
      + (pd_data_i[OBL_HDR_MASK_BIT] ? LENGTH_W'(MASK_WORDS) : '0) : length_q;
  assign word_last = take && (word_q + 1'b1 == length);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || flush) begin
      word_q    <= '0;
      length_q  <= '0;
      records_q <= '0;
    end else if (take) begin
      length_q <= length;
      word_q   <= word_last ? '0 : word_q + 1'b1;
      if (word_last) begin
        records_q <= records_q + 1'b1;
      end
    end
  end

  // Port closed in reset, outside the window and after an error or the last record
  assert property (@(posedge clk_i) !rst_ni |-> !pd_ready_o);
  assert property (@(posedge clk_i) !rst_ni |=> !pd_ready_o && !chan_valid && !mask_valid
      && !header_error && fifo_count_q == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pd_ready_o |-> open && mode);
  assert property (@(posedge clk_i) disable iff (!rst_ni) error_q || done_q |-> !pd_ready_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push || mask_take |-> take);

  // Never more words than the session's records
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> records_q < patterns);
  assert property (@(posedge clk_i) disable iff (!rst_ni) record_end |-> word_last);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_q && open |-> records_q == patterns);

  // Header errors
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_error |-> error_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) header_error |=> !header_error);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !flush && !error_q |=> !error_q
      || header_error);

  // Data FIFO bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q <= FULL);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_push |-> fifo_count_q != FULL);
  assert property (@(posedge clk_i) disable iff (!rst_ni) fifo_pop |-> fifo_count_q != '0);

  // Mask queue never overwritten, and never empty when a deterministic unload needs its mask
  assert property (@(posedge clk_i) disable iff (!rst_ni) queue_push || mask_take |->
                   !queue_valid_q[queue_wr_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode && mask_next |-> mask_valid);

  // Channel bits held until a step takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni) mode && step |-> chan_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) chan_valid && !step && !flush |=>
                   chan_valid && $stable(chan_bits));

  // Starvation only on a waiting step
  assert property (@(posedge clk_i) disable iff (!rst_ni) starved |-> want && !chan_valid);

  // Exercise both record kinds, both errors and a full FIFO and queue
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_take
      && pd_data_i[OBL_HDR_MASK_BIT]);
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_take
      && !pd_data_i[OBL_HDR_MASK_BIT]);
  cover property (@(posedge clk_i) disable iff (!rst_ni) header_error);
  cover property (@(posedge clk_i) disable iff (!rst_ni) starved);
  cover property (@(posedge clk_i) disable iff (!rst_ni) fifo_count_q == FULL);
  cover property (@(posedge clk_i) disable iff (!rst_ni) queue_valid_q == 2'b11);
  cover property (@(posedge clk_i) disable iff (!rst_ni) done_q && open);

endmodule

bind obm_lbist_stream obm_lbist_stream_chk #(
    .NUM_CHAINS(NUM_CHAINS),
    .NUM_INPUTS(NUM_INPUTS),
    .COUNT_W   (COUNT_W),
    .FIFO_DEPTH(FIFO_DEPTH)
) u_stream_chk (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .mode         (cfg.cfg.mode),
    .patterns     (cfg.cfg.patterns),
    .init_steps   (cfg.cfg.init_steps),
    .shift_len    (cfg.cfg.shift_len),
    .flush        (stream.flush),
    .open         (stream.open),
    .header_error (stream.header_error),
    .starved      (stream.starved),
    .step         (step.step),
    .want         (step.want),
    .mask_next    (step.mask_next),
    .chan_valid   (chan.valid),
    .chan_bits    (chan.bits),
    .mask_valid   (mask.valid),
    .pd_valid_i   (pd_valid_i),
    .pd_ready_o   (pd_ready_o),
    .pd_data_i    (pd_data_i),
    .error_q      (error_q),
    .done_q       (done_q),
    .record_end   (record_end),
    .fifo_count_q (fifo_count_q),
    .fifo_push    (fifo_push),
    .fifo_pop     (fifo_pop),
    .queue_valid_q(queue_valid_q),
    .queue_wr_q   (queue_wr_q),
    .queue_push   (queue_push),
    .mask_take    (mask_take)
);
