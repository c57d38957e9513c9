// Logic BIST APB4 register file

module obm_lbist_apb
  import obm_lbist_pkg::*;
#(
    parameter int unsigned                         NUM_CHAINS   = 64,
    parameter int unsigned                         MAX_SHIFT    = 1024,
    parameter int unsigned                         RING_W       = 64,
    parameter int unsigned                         MISR_W       = 64,
    parameter int unsigned                         NUM_INPUTS   = 8,
    parameter int unsigned                         NUM_SIGS     = 8,
    parameter bit                                  DET_EN       = 1'b1,
    parameter obl_cfg_t                            DEFAULT_CFG  = OBL_DEFAULT_CFG,
    parameter logic           [     OBL_MAX_W-1:0] DEFAULT_SEED = OBL_DEFAULT_SEED,
    parameter obl_sig_table_t                      DEFAULT_SIGS = OBL_DEFAULT_SIGS,
    parameter logic           [OBL_MAX_CHAINS-1:0] DEFAULT_MASK = OBL_DEFAULT_MASK
) (
    input  logic                                      clk_i,
    input  logic                                      rst_ni,
    input  logic                                      psel_i,
    input  logic                                      penable_i,
    input  logic                                      pwrite_i,
    input  logic                 [OBL_APB_ADDR_W-1:0] paddr_i,
    input  logic                 [    OBL_WORD_W-1:0] pwdata_i,
    input  logic                 [               3:0] pstrb_i,
    input  logic                 [               2:0] pprot_i,
    output logic                 [    OBL_WORD_W-1:0] prdata_o,
    output logic                                      pready_o,
    output logic                                      pslverr_o,
    output logic                                      irq_o,
           obm_lbist_cfg_if.regs                      cfg,
           obm_lbist_ctl_if.regs                      ctl
);

  localparam int unsigned DATA_W = OBL_WORD_W;
  localparam int unsigned WORD_W = OBL_APB_ADDR_W - 2;
  localparam int unsigned SEED_WORDS = RING_W / DATA_W;
  localparam int unsigned SIG_WORDS = MISR_W / DATA_W;
  localparam int unsigned MASK_WORDS = obl_words(NUM_CHAINS);
  localparam int unsigned MASK_BITS = MASK_WORDS * DATA_W;
  localparam int unsigned MAX_W_WORDS = OBL_MAX_W / DATA_W;
  localparam int unsigned MAX_MASK_WORDS = OBL_MAX_CHAINS / DATA_W;
  localparam int unsigned NUM_CFG_WORDS = 6;
  localparam int unsigned NUM_COUNTS = 3;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [WORD_W-1:0] reg_word_t;

  // Register word addresses
  localparam reg_word_t REG_ID = OBL_REG_ID[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CAPS0 = OBL_REG_CAPS0[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CAPS1 = OBL_REG_CAPS1[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CTRL = OBL_REG_CTRL[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_STATUS = OBL_REG_STATUS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CFG = OBL_REG_CFG[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_SHIFT_LEN = OBL_REG_SHIFT_LEN[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_PATTERNS = OBL_REG_PATTERNS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_INTERVAL = OBL_REG_INTERVAL[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_TIMING = OBL_REG_TIMING[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_STREAM_TIMEOUT = OBL_REG_STREAM_TIMEOUT[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_IRQ_STATUS = OBL_REG_IRQ_STATUS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_IRQ_ENABLE = OBL_REG_IRQ_ENABLE[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_APPLIED = OBL_REG_APPLIED[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CYCLES = OBL_REG_CYCLES[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_CHECKPOINTS = OBL_REG_CHECKPOINTS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_SESSIONS = OBL_REG_SESSIONS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_FAILS = OBL_REG_FAILS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_ABORTS = OBL_REG_ABORTS[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_SEED = OBL_REG_SEED[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_FAIL_SIG = OBL_REG_FAIL_SIG[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_MASK = OBL_REG_MASK[OBL_APB_ADDR_W-1:2];
  localparam reg_word_t REG_EXP_SIG = OBL_REG_EXP_SIG[OBL_APB_ADDR_W-1:2];

  // Counter order, also their register order
  localparam int unsigned CNT_SESSIONS = 0;
  localparam int unsigned CNT_FAILS = 1;
  localparam int unsigned CNT_ABORTS = 2;

  // CTRL bits
  localparam int unsigned CTRL_START = 0;
  localparam int unsigned CTRL_ABORT = 1;

  localparam word_t CAPS0_VALUE = {3'd0, 5'(NUM_SIGS), 3'd0, 5'(NUM_INPUTS), DET_EN, 5'd0, 10'(NUM_CHAINS)};
  localparam word_t CAPS1_VALUE = {8'(MISR_W), 8'(RING_W), 3'd0, 13'(MAX_SHIFT)};

  // Expand byte strobes to a bit mask
  function automatic word_t strobe_mask(logic [3:0] strobe);
    word_t mask;
    for (int unsigned b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // Replace the strobed bytes of a word
  function automatic word_t merge_bytes(word_t old, word_t data, word_t mask);
    return (old & ~mask) | (data & mask);
  endfunction

  // Transfer phases
  typedef enum logic [1:0] {
    PH_IDLE,
    PH_ACCESS,
    PH_DONE
  } phase_e;

  phase_e                      phase_q;
  logic   [OBL_APB_ADDR_W-1:0] addr_q;
  logic                        access_go;

  assign access_go = (phase_q == PH_ACCESS) && psel_i && penable_i;

  // Decode the captured address
  reg_word_t reg_word;
  logic      aligned;
  logic      fixed_hit;
  logic      seed_hit;
  logic      fail_hit;
  logic      mask_hit;
  logic      sig_hit;
  logic      cfg_reg;
  logic      xfer_error;

  assign reg_word = addr_q[OBL_APB_ADDR_W-1:2];
  assign aligned = (addr_q[1:0] == 2'b00);
  assign fixed_hit = (reg_word <= REG_ABORTS);
  assign seed_hit = (reg_word[WORD_W-1:2] == REG_SEED[WORD_W-1:2]) && (32'(reg_word[1:0]) < SEED_WORDS);
  assign fail_hit = (reg_word[WORD_W-1:2] == REG_FAIL_SIG[WORD_W-1:2]) && (32'(reg_word[1:0]) < SIG_WORDS);
  assign mask_hit = (reg_word[WORD_W-1:4] == REG_MASK[WORD_W-1:4]) && (32'(reg_word[3:0]) < MASK_WORDS);
  assign sig_hit = (reg_word[WORD_W-1:6] == REG_EXP_SIG[WORD_W-1:6]) &&
      (32'(reg_word[5:2]) < NUM_SIGS) && (32'(reg_word[1:0]) < SIG_WORDS);
  assign cfg_reg = ((reg_word >= REG_CFG) && (reg_word <= REG_STREAM_TIMEOUT)) || seed_hit || mask_hit || sig_hit;
  assign xfer_error = !aligned || !(fixed_hit || seed_hit || fail_hit || mask_hit || sig_hit) ||
      (pwrite_i && !pprot_i[0]);

  // Hold the register fields
  obl_cfg_t                                  cfg_q;
  logic        [     RING_W-1:0]             seed_q;
  logic        [ NUM_CHAINS-1:0]             mask_q;
  logic        [   NUM_SIGS-1:0][MISR_W-1:0] sigs_q;
  logic        [OBL_NUM_IRQ-1:0]             irq_status_q;
  logic        [OBL_NUM_IRQ-1:0]             irq_enable_q;
  word_t                                     count_q      [   NUM_COUNTS];
  logic                                      done_q;
  logic                                      pass_q;
  obl_result_e                               result_q;

  // Lay the configuration out as register words
  word_t                                     cfg_words    [NUM_CFG_WORDS];

  assign cfg_words[0] = {
    4'd0,
    cfg_q.init_steps,
    3'd0,
    cfg_q.shift_div,
    cfg_q.dead_post,
    cfg_q.dead_pre,
    1'b0,
    cfg_q.capture,
    2'd0,
    cfg_q.stop_on_fail,
    cfg_q.mode
  };
  assign cfg_words[1] = DATA_W'(cfg_q.shift_len);
  assign cfg_words[2] = DATA_W'(cfg_q.patterns);
  assign cfg_words[3] = DATA_W'(cfg_q.interval);
  assign cfg_words[4] = {cfg_q.ack_timeout, cfg_q.reset_cycles, cfg_q.settle};
  assign cfg_words[5] = DATA_W'(cfg_q.stream_timeout);

  // Widen the tables to the largest build, so every word index is in range
  logic [MAX_W_WORDS-1:0][DATA_W-1:0] seed_view;
  logic [MAX_W_WORDS-1:0][DATA_W-1:0] fail_view;
  logic [MAX_MASK_WORDS-1:0][DATA_W-1:0] mask_view;
  logic [OBL_MAX_SIGS-1:0][MAX_W_WORDS-1:0][DATA_W-1:0] sig_view;

  assign seed_view = (MAX_W_WORDS * DATA_W)'(seed_q);
  assign fail_view = (MAX_W_WORDS * DATA_W)'(ctl.fail_sig);
  assign mask_view = (MAX_MASK_WORDS * DATA_W)'(mask_q);

  for (genvar s = 0; s < OBL_MAX_SIGS; s++) begin : g_sig_view
    if (s < NUM_SIGS) begin : g_used
      assign sig_view[s] = (MAX_W_WORDS * DATA_W)'(sigs_q[s]);
    end else begin : g_unused
      assign sig_view[s] = '0;
    end
  end

  // Show the session status. DONE, PASS and RESULT follow done_o and pass_o. They are set with
  // the done strobe and cleared when the next session turns busy.
  logic        status_done;
  logic        status_pass;
  obl_result_e status_result;
  word_t       status_word;

  assign status_done   = !ctl.busy && (done_q || ctl.done);
  assign status_pass   = status_done && (ctl.done ? (ctl.result == OBL_RESULT_PASSED) : pass_q);
  assign status_result = ctl.busy ? OBL_RESULT_NONE : (ctl.done ? ctl.result : result_q);
  assign status_word   = {21'd0, status_result, 1'b0, ctl.phase, 1'b0, status_pass, status_done, ctl.busy};

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      done_q   <= 1'b0;
      pass_q   <= 1'b0;
      result_q <= OBL_RESULT_NONE;
    end else begin
      done_q   <= status_done;
      pass_q   <= status_pass;
      result_q <= status_result;
    end
  end

  // Select the fixed register words
  word_t fixed_data;

  always_comb begin
    unique case (reg_word)
      REG_ID: fixed_data = OBL_ID;
      REG_CAPS0: fixed_data = CAPS0_VALUE;
      REG_CAPS1: fixed_data = CAPS1_VALUE;
      REG_STATUS: fixed_data = status_word;
      REG_CFG: fixed_data = cfg_words[0];
      REG_SHIFT_LEN: fixed_data = cfg_words[1];
      REG_PATTERNS: fixed_data = cfg_words[2];
      REG_INTERVAL: fixed_data = cfg_words[3];
      REG_TIMING: fixed_data = cfg_words[4];
      REG_STREAM_TIMEOUT: fixed_data = cfg_words[5];
      REG_IRQ_STATUS: fixed_data = DATA_W'(irq_status_q);
      REG_IRQ_ENABLE: fixed_data = DATA_W'(irq_enable_q);
      REG_APPLIED: fixed_data = DATA_W'(ctl.applied);
      REG_CYCLES: fixed_data = ctl.cycles;
      REG_CHECKPOINTS: begin
        fixed_data = {11'd0, ctl.first_fail, 3'd0, ctl.failed, 3'd0, ctl.compared};
      end
      REG_SESSIONS: fixed_data = count_q[CNT_SESSIONS];
      REG_FAILS: fixed_data = count_q[CNT_FAILS];
      REG_ABORTS: fixed_data = count_q[CNT_ABORTS];
      default: fixed_data = '0;
    endcase
  end

  // Select the read word by region
  word_t read_data;

  always_comb begin
    if (seed_hit) begin
      read_data = seed_view[reg_word[1:0]];
    end else if (fail_hit) begin
      read_data = fail_view[reg_word[1:0]];
    end else if (mask_hit) begin
      read_data = mask_view[reg_word[3:0]];
    end else if (sig_hit) begin
      read_data = sig_view[reg_word[5:2]][reg_word[1:0]];
    end else begin
      read_data = fixed_data;
    end
  end

  // Step the transfer. The address is taken in the setup cycle, or in the first cycle out of
  // reset for a transfer already in its access phase, so that transfer is taken up again.
  logic  pslverr_q;
  word_t prdata_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q   <= PH_IDLE;
      addr_q    <= '0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      unique case (phase_q)
        PH_IDLE: begin
          if (psel_i) begin
            phase_q <= PH_ACCESS;
            addr_q  <= paddr_i;
          end
        end
        PH_ACCESS: begin
          if (!access_go) begin
            phase_q <= PH_IDLE;
          end else begin
            phase_q   <= PH_DONE;
            pslverr_q <= xfer_error;
            prdata_q  <= (xfer_error || pwrite_i) ? '0 : read_data;
          end
        end
        default: begin
          phase_q   <= PH_IDLE;
          pslverr_q <= 1'b0;
          prdata_q  <= '0;
        end
      endcase
    end
  end

  // Register the write for the completing cycle
  logic      write_q;
  logic      write_cfg_q;
  reg_word_t write_word_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_cfg_q  <= 1'b0;
      write_word_q <= '0;
    end else begin
      write_q      <= access_go && pwrite_i && !xfer_error;
      write_cfg_q  <= access_go && pwrite_i && !xfer_error && cfg_reg;
      write_word_q <= reg_word;
    end
  end

  // Refuse a configuration write that completes while a session runs. The session can turn
  // busy in the completing cycle itself, so the error is decided there and not a cycle early.
  logic cfg_refused;

  assign cfg_refused = write_cfg_q && ctl.busy;
  assign pready_o    = (phase_q == PH_DONE) && rst_ni;
  assign pslverr_o   = pready_o && (pslverr_q || cfg_refused);
  assign prdata_o    = prdata_q;

  // Apply writes in the cycle where pready_o is high, with the data still on the bus
  logic  write_done;
  word_t write_mask;

  assign write_done = write_q && (phase_q == PH_DONE) && !cfg_refused;
  assign write_mask = strobe_mask(pstrb_i);

  // Merge the strobed bytes into the configuration words
  word_t cfg_next_words[NUM_CFG_WORDS];

  for (genvar i = 0; i < NUM_CFG_WORDS; i++) begin : g_cfg_next
    assign cfg_next_words[i] = merge_bytes(cfg_words[i], pwdata_i, write_mask);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= DEFAULT_CFG;
    end else if (write_done) begin
      unique case (write_word_q)
        REG_CFG: begin
          cfg_q.mode         <= cfg_next_words[0][0];
          cfg_q.stop_on_fail <= cfg_next_words[0][1];
          cfg_q.capture      <= cfg_next_words[0][6:4];
          cfg_q.dead_pre     <= cfg_next_words[0][11:8];
          cfg_q.dead_post    <= cfg_next_words[0][15:12];
          cfg_q.shift_div    <= cfg_next_words[0][20:16];
          cfg_q.init_steps   <= cfg_next_words[0][27:24];
        end
        REG_SHIFT_LEN:      cfg_q.shift_len <= cfg_next_words[1][OBL_SHIFT_W-1:0];
        REG_PATTERNS:       cfg_q.patterns <= cfg_next_words[2][OBL_PATTERN_W-1:0];
        REG_INTERVAL:       cfg_q.interval <= cfg_next_words[3][OBL_PATTERN_W-1:0];
        REG_TIMING: begin
          cfg_q.settle       <= cfg_next_words[4][7:0];
          cfg_q.reset_cycles <= cfg_next_words[4][15:8];
          cfg_q.ack_timeout  <= cfg_next_words[4][31:16];
        end
        REG_STREAM_TIMEOUT: cfg_q.stream_timeout <= cfg_next_words[5][15:0];
        default:            ;
      endcase
    end
  end

  // Write the seed, mask and signature words by byte
  logic [MAX_W_WORDS*DATA_W-1:0] seed_next;
  logic [         MASK_BITS-1:0] mask_next;

  always_comb begin
    seed_next = (MAX_W_WORDS * DATA_W)'(seed_q);
    for (int unsigned w = 0; w < SEED_WORDS; w++) begin
      if (write_done && (write_word_q == REG_SEED + reg_word_t'(w))) begin
        seed_next[DATA_W*w+:DATA_W] = merge_bytes(seed_next[DATA_W*w+:DATA_W], pwdata_i, write_mask);
      end
    end
  end

  always_comb begin
    mask_next = MASK_BITS'(mask_q);
    for (int unsigned w = 0; w < MASK_WORDS; w++) begin
      if (write_done && (write_word_q == REG_MASK + reg_word_t'(w))) begin
        mask_next[DATA_W*w+:DATA_W] = merge_bytes(mask_next[DATA_W*w+:DATA_W], pwdata_i, write_mask);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      seed_q <= DEFAULT_SEED[RING_W-1:0];
      mask_q <= DEFAULT_MASK[NUM_CHAINS-1:0];
    end else begin
      seed_q <= seed_next[RING_W-1:0];
      mask_q <= mask_next[NUM_CHAINS-1:0];
    end
  end

  for (genvar s = 0; s < NUM_SIGS; s++) begin : g_sig
    logic [MISR_W-1:0] sig_next;

    always_comb begin
      sig_next = sigs_q[s];
      for (int unsigned w = 0; w < SIG_WORDS; w++) begin
        if (write_done && (write_word_q == REG_EXP_SIG + reg_word_t'(4 * s + w))) begin
          sig_next[DATA_W*w+:DATA_W] = merge_bytes(sig_next[DATA_W*w+:DATA_W], pwdata_i, write_mask);
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        sigs_q[s] <= DEFAULT_SIGS[s][MISR_W-1:0];
      end else begin
        sigs_q[s] <= sig_next;
      end
    end
  end

  // Drive the units
  assign cfg.cfg  = cfg_q;
  assign cfg.seed = seed_q;
  assign cfg.mask = mask_q;
  assign cfg.sigs = sigs_q;

  // Pulse the commands in the cycle after the CTRL write
  logic ctrl_write;

  assign ctrl_write = write_done && (write_word_q == REG_CTRL) && pstrb_i[0];

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      ctl.start <= 1'b0;
      ctl.abort <= 1'b0;
    end else begin
      ctl.start <= ctrl_write && pwdata_i[CTRL_START];
      ctl.abort <= ctrl_write && pwdata_i[CTRL_ABORT];
    end
  end

  // Gather the session events
  logic [OBL_NUM_IRQ-1:0] irq_set;
  logic [ NUM_COUNTS-1:0] count_inc;

  always_comb begin
    irq_set = '0;
    if (ctl.done && (ctl.result != OBL_RESULT_NONE)) begin
      irq_set[3'(ctl.result)-3'd1] = 1'b1;
    end

    count_inc = '0;
    count_inc[CNT_SESSIONS] = ctl.done;
    count_inc[CNT_FAILS] = ctl.done && (ctl.result == OBL_RESULT_FAILED);
    count_inc[CNT_ABORTS] = ctl.done && (ctl.result == OBL_RESULT_ABORTED);
  end

  // Update the status bits. A set wins over a clear of the same bit.
  logic [OBL_NUM_IRQ-1:0] irq_clear;
  logic [OBL_NUM_IRQ-1:0] irq_status_next;
  logic [OBL_NUM_IRQ-1:0] irq_enable_next;

  assign irq_clear = (write_done && (write_word_q == REG_IRQ_STATUS)) ?
      (pwdata_i[OBL_NUM_IRQ-1:0] & write_mask[OBL_NUM_IRQ-1:0]) : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_done && (write_word_q == REG_IRQ_ENABLE) && pstrb_i[0]) ?
      pwdata_i[OBL_NUM_IRQ-1:0] : irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      irq_o        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      irq_o        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Count session ends. A clear meeting an increment leaves 1.
  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic clear;

    assign clear = write_done && (write_word_q == REG_SESSIONS + reg_word_t'(i)) && (pstrb_i != '0);

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        count_q[i] <= '0;
      end else if (clear) begin
        count_q[i] <= DATA_W'(count_inc[i]);
      end else if (count_inc[i] && (count_q[i] != '1)) begin
        count_q[i] <= count_q[i] + 1'b1;
      end
    end
  end

  // Mark the unused protection bits
  logic unused_pprot;
  assign unused_pprot = ^pprot_i[2:1];

endmodule
