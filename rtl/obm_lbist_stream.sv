// Logic BIST pattern stream

module obm_lbist_stream
  import obm_lbist_pkg::*;
#(
    parameter  int unsigned NUM_CHAINS = 64,
    parameter  int unsigned MAX_SHIFT  = 1024,
    parameter  int unsigned NUM_INPUTS = 8,
    localparam int unsigned MASK_WORDS = obl_words(NUM_CHAINS),
    localparam int unsigned FIFO_DEPTH = obl_fifo_depth(NUM_CHAINS),
    localparam int unsigned BUF_W      = OBL_WORD_W + NUM_INPUTS
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
           obm_lbist_cfg_if.unit      cfg,
           obm_lbist_stream_if.stream stream,
           obm_lbist_step_if.stream   step,
           obm_lbist_chan_if.stream   chan,
           obm_lbist_mask_if.stream   mask,
    input  logic                      pd_valid_i,
    output logic                      pd_ready_o,
    input  logic [    OBL_WORD_W-1:0] pd_data_i
);

  localparam int unsigned MASK_IDX_W = (MASK_WORDS > 1) ? obl_log2(MASK_WORDS) : 1;
  localparam int unsigned PTR_W = obl_log2(FIFO_DEPTH);
  localparam int unsigned COUNT_W = obl_log2(FIFO_DEPTH + 1);
  localparam int unsigned GRAIN = NUM_INPUTS & ~(NUM_INPUTS - 1);
  localparam int unsigned STEP_GRAINS = NUM_INPUTS / GRAIN;
  localparam int unsigned WORD_GRAINS = OBL_WORD_W / GRAIN;
  localparam int unsigned BUF_GRAINS = BUF_W / GRAIN;
  localparam int unsigned FILL_W = obl_log2(BUF_GRAINS + 1);
  localparam int unsigned OFFSET_W = obl_log2(WORD_GRAINS);
  localparam int unsigned INIT_W = $bits(OBL_DEFAULT_CFG.init_steps);
  localparam int unsigned STEPS_W = obl_log2(MAX_SHIFT + (1 << INIT_W));
  localparam int unsigned LENGTH_W = STEPS_W + obl_log2(STEP_GRAINS);
  localparam int unsigned GRAINS_W = (LENGTH_W > OFFSET_W) ? LENGTH_W : OFFSET_W + 1;
  localparam int unsigned WORD_IDX_W = GRAINS_W - OFFSET_W;
  localparam int unsigned TIMEOUT_W = $bits(OBL_DEFAULT_CFG.stream_timeout);
  localparam logic [MASK_IDX_W-1:0] LAST_MASK_WORD = MASK_IDX_W'(MASK_WORDS - 1);
  localparam logic [PTR_W-1:0] LAST_SLOT = PTR_W'(FIFO_DEPTH - 1);
  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(FIFO_DEPTH);
  localparam logic [FILL_W-1:0] STEP_FILL = FILL_W'(STEP_GRAINS);
  localparam logic [FILL_W-1:0] WORD_FILL = FILL_W'(WORD_GRAINS);

  typedef struct packed {
    logic [7:0]  marker;
    logic [6:0]  reserved;
    logic        mask;
    logic [15:0] number;
  } header_t;

  typedef enum logic [1:0] {
    PARSE_HEADER,
    PARSE_MASK,
    PARSE_DATA
  } parse_e;

  typedef struct packed {
    logic                  last;
    logic [OBL_WORD_W-1:0] data;
  } slot_t;

  localparam int unsigned SLOT_W = $bits(slot_t);

  // Record geometry
  logic      [  GRAINS_W-1:0]                 grains_last_q;
  logic      [WORD_IDX_W-1:0]                 data_last;
  logic      [OBL_WORD_W-1:0]                 last_word_mask;
  logic      [    FILL_W-1:0]                 last_word_count;

  // Parser
  parse_e                                     parse_q;
  logic      [MASK_IDX_W-1:0]                 mask_idx_q;
  logic      [WORD_IDX_W-1:0]                 data_idx_q;
  logic      [          15:0]                 number_q;
  logic      [OBL_PATTERN_W-1:0]              records_left_q;
  logic                                       error_q;
  logic                                       done_q;
  logic                                       header_error_q;
  logic                                       ready_q;
  header_t                                    header;
  logic                                       take;
  logic                                       header_take;
  logic                                       header_ok;
  logic                                       mask_take;
  logic                                       mask_last;
  logic                                       data_take;
  logic                                       record_end;
  parse_e                                     parse_d;
  logic                                       error_d;
  logic                                       done_d;
  logic                                       room_d;

  // Mask queue
  logic      [           1:0][NUM_CHAINS-1:0] queue_mask_q;
  logic      [           1:0]                 queue_valid_q;
  logic                                       queue_wr_q;
  logic                                       queue_rd_q;
  logic      [NUM_CHAINS-1:0]                 queue_load;
  logic      [NUM_CHAINS-1:0]                 queue_data;
  logic                                       queue_write_cfg;
  logic                                       queue_push;
  logic                                       queue_pop;
  logic      [           1:0]                 queue_valid_d;
  logic                                       queue_wr_d;

  // Data FIFO
  slot_t     [FIFO_DEPTH-1:0]                 fifo_q;
  logic      [     PTR_W-1:0]                 fifo_wr_q;
  logic      [     PTR_W-1:0]                 fifo_rd_q;
  logic      [   COUNT_W-1:0]                 fifo_count_q;
  logic                                       fifo_push;
  logic                                       fifo_pop;
  logic      [   COUNT_W-1:0]                 fifo_count_d;

  // Unpacker
  logic      [     BUF_W-1:0]                 buf_q;
  logic      [    FILL_W-1:0]                 fill_q;
  logic                                       chan_valid_q;
  slot_t                                      head;
  logic      [OBL_WORD_W-1:0]                 head_bits;
  logic      [    FILL_W-1:0]                 head_count;
  logic                                       step_pop;
  logic      [     BUF_W-1:0]                 buf_kept;
  logic      [    FILL_W-1:0]                 fill_kept;
  logic      [     BUF_W-1:0]                 insert;
  logic      [     BUF_W-1:0]                 buf_d;
  logic      [    FILL_W-1:0]                 fill_d;

  // Starvation
  logic      [ TIMEOUT_W-1:0]                 wait_left_q;
  logic                                       wait_last_q;
  logic      [ TIMEOUT_W-1:0]                 wait_left_d;

  // Derive the record length from the configuration, in grains. A grain is the largest power of
  // two that divides NUM_INPUTS, so steps and records are whole grains and the unpacker needs
  // fewer insert positions. The register follows the steady configuration and needs no reset.
  always_ff @(posedge clk_i) begin
    grains_last_q <= (GRAINS_W'(cfg.cfg.init_steps) + GRAINS_W'(cfg.cfg.shift_len))
        * GRAINS_W'(STEP_GRAINS) - GRAINS_W'(1);
  end

  assign data_last       = grains_last_q[GRAINS_W-1:OFFSET_W];
  assign last_word_count = FILL_W'(grains_last_q[OFFSET_W-1:0]) + FILL_W'(1);

  always_comb begin
    for (int unsigned grain = 0; grain < WORD_GRAINS; grain++) begin
      last_word_mask[grain*GRAIN+:GRAIN] = {GRAIN{OFFSET_W'(grain) <= grains_last_q[OFFSET_W-1:0]}};
    end
  end

  // Classify the word taken
  assign header      = header_t'(pd_data_i);
  assign take        = pd_valid_i && pd_ready_o;
  assign header_take = take && (parse_q == PARSE_HEADER);
  assign header_ok   = (header.marker == OBL_HDR_MARKER) && (header.reserved == '0)
      && (header.number == number_q);
  assign mask_take   = take && (parse_q == PARSE_MASK);
  assign mask_last   = (mask_idx_q == LAST_MASK_WORD);
  assign data_take   = take && (parse_q == PARSE_DATA);
  assign record_end  = data_take && (data_idx_q == data_last);

  // Step the parser
  always_comb begin
    parse_d = parse_q;
    if (header_take && header_ok) begin
      parse_d = header.mask ? PARSE_MASK : PARSE_DATA;
    end else if (mask_take && mask_last) begin
      parse_d = PARSE_DATA;
    end else if (record_end) begin
      parse_d = PARSE_HEADER;
    end
  end

  assign error_d = error_q || (header_take && !header_ok);
  assign done_d  = done_q || (record_end && (records_left_q == OBL_PATTERN_W'(1)));

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      parse_q        <= PARSE_HEADER;
      mask_idx_q     <= '0;
      data_idx_q     <= '0;
      number_q       <= '0;
      records_left_q <= '0;
      error_q        <= 1'b0;
      done_q         <= 1'b0;
      header_error_q <= 1'b0;
    end else if (stream.flush) begin
      parse_q        <= PARSE_HEADER;
      mask_idx_q     <= '0;
      data_idx_q     <= '0;
      number_q       <= '0;
      records_left_q <= cfg.cfg.patterns;
      error_q        <= 1'b0;
      done_q         <= 1'b0;
      header_error_q <= 1'b0;
    end else begin
      parse_q        <= parse_d;
      error_q        <= error_d;
      done_q         <= done_d;
      header_error_q <= header_take && !header_ok;

      if (header_take) begin
        mask_idx_q <= '0;
        data_idx_q <= '0;
      end

      if (mask_take) begin
        mask_idx_q <= mask_idx_q + 1'b1;
      end

      if (data_take) begin
        data_idx_q <= data_idx_q + 1'b1;
      end

      if (record_end) begin
        number_q       <= number_q + 1'b1;
        records_left_q <= records_left_q - 1'b1;
      end
    end
  end

  assign stream.header_error = header_error_q;

  // Fill the mask queue from the header or the mask words, and pop it after a load
  assign queue_write_cfg = header_take && header_ok && !header.mask;
  assign queue_push      = queue_write_cfg || (mask_take && mask_last);
  assign queue_pop       = step.mask_next && queue_valid_q[queue_rd_q];

  always_comb begin
    queue_valid_d = queue_valid_q;
    if (queue_pop) begin
      queue_valid_d[queue_rd_q] = 1'b0;
    end
    if (queue_push) begin
      queue_valid_d[queue_wr_q] = 1'b1;
    end
  end

  assign queue_wr_d = queue_wr_q ^ queue_push;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stream.flush) begin
      queue_valid_q <= '0;
      queue_wr_q    <= 1'b0;
      queue_rd_q    <= 1'b0;
    end else begin
      queue_valid_q <= queue_valid_d;
      queue_wr_q    <= queue_wr_d;
      queue_rd_q    <= queue_rd_q ^ queue_pop;
    end
  end

  // Write MASK whole, or one mask word into the chains it covers
  always_comb begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      queue_load[chain] = queue_write_cfg;
      queue_data[chain] = queue_write_cfg ? cfg.mask[chain] : pd_data_i[chain%OBL_WORD_W];
      if (mask_idx_q == MASK_IDX_W'(chain / OBL_WORD_W)) begin
        queue_load[chain] = queue_write_cfg || mask_take;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned chain = 0; chain < NUM_CHAINS; chain++) begin
      if (queue_load[chain]) begin
        queue_mask_q[queue_wr_q][chain] <= queue_data[chain];
      end
    end
  end

  assign mask.valid = queue_valid_q[queue_rd_q];
  assign mask.mask  = queue_mask_q[queue_rd_q];

  // Queue data words, tagging the last word of a record
  assign fifo_push    = data_take;
  assign fifo_count_d = fifo_count_q + COUNT_W'(fifo_push) - COUNT_W'(fifo_pop);

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stream.flush) begin
      fifo_wr_q    <= '0;
      fifo_rd_q    <= '0;
      fifo_count_q <= '0;
    end else begin
      fifo_count_q <= fifo_count_d;
      if (fifo_push) begin
        fifo_wr_q <= (fifo_wr_q == LAST_SLOT) ? '0 : fifo_wr_q + 1'b1;
      end
      if (fifo_pop) begin
        fifo_rd_q <= (fifo_rd_q == LAST_SLOT) ? '0 : fifo_rd_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (fifo_push) begin
      fifo_q[fifo_wr_q] <= '{last: record_end, data: pd_data_i};
    end
  end

  // Open the port for the next word when its destination has room. The window itself is
  // combined after the register, because the session closes it in the cycle of a stop.
  always_comb begin
    case (parse_d)
      PARSE_HEADER: room_d = !queue_valid_d[queue_wr_d];
      PARSE_DATA:   room_d = (fifo_count_d != FULL);
      default:      room_d = 1'b1;
    endcase
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else if (stream.flush) begin
      ready_q <= cfg.cfg.mode;
    end else begin
      ready_q <= stream.open && cfg.cfg.mode && !error_d && !done_d && room_d;
    end
  end

  assign pd_ready_o = ready_q && stream.open && rst_ni;

  // Read the FIFO head. An AND-OR of decoded slots maps to fewer cells than a mux tree.
  always_comb begin
    head = '0;
    for (int unsigned slot = 0; slot < FIFO_DEPTH; slot++) begin
      head = head | (fifo_q[slot] & {SLOT_W{fifo_rd_q == PTR_W'(slot)}});
    end
  end

  // Drop the padding of the last word of a record
  assign head_bits  = head.last ? (head.data & last_word_mask) : head.data;
  assign head_count = head.last ? last_word_count : WORD_FILL;

  // Pop the bits of a step and refill from the FIFO once a step's bits or fewer remain
  assign step_pop  = step.step && chan_valid_q;
  assign buf_kept  = step_pop ? (buf_q >> NUM_INPUTS) : buf_q;
  assign fill_kept = step_pop ? (fill_q - STEP_FILL) : fill_q;
  assign fifo_pop  = (fifo_count_q != '0) && (fill_kept <= STEP_FILL);

  always_comb begin
    insert = '0;
    for (int unsigned offset = 0; offset <= STEP_GRAINS; offset++) begin
      if (fill_kept == FILL_W'(offset)) begin
        insert = BUF_W'(head_bits) << (offset * GRAIN);
      end
    end
  end

  assign buf_d  = fifo_pop ? (buf_kept | insert) : buf_kept;
  assign fill_d = fifo_pop ? (fill_kept + head_count) : fill_kept;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || stream.flush) begin
      buf_q        <= '0;
      fill_q       <= '0;
      chan_valid_q <= 1'b0;
    end else begin
      buf_q        <= buf_d;
      fill_q       <= fill_d;
      chan_valid_q <= (fill_d >= STEP_FILL);
    end
  end

  assign chan.valid = chan_valid_q;
  assign chan.bits  = buf_q[NUM_INPUTS-1:0];

  // Count down the cycles a step may still wait. The count reloads STREAM_TIMEOUT in every
  // cycle without a waiting step and stops at zero, so a limit of 0 never reaches the last cycle.
  always_comb begin
    wait_left_d = cfg.cfg.stream_timeout;
    if (step.want) begin
      wait_left_d = (wait_left_q == '0) ? wait_left_q : wait_left_q - 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      wait_left_q <= '0;
      wait_last_q <= 1'b0;
    end else begin
      wait_left_q <= wait_left_d;
      wait_last_q <= (wait_left_d == TIMEOUT_W'(1));
    end
  end

  assign stream.starved = step.want && wait_last_q;

endmodule
