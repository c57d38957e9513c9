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

  // Words from ID to ABORTS, each selected by its own decode
  localparam int unsigned NUM_FIXED = int'(REG_ABORTS) + 1;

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

  // Lay a configuration out as its register words
  function automatic word_t cfg_word(obl_cfg_t value, int unsigned index);
    unique case (index)
      0: begin
        return {
          4'd0,
          value.init_steps,
          3'd0,
          value.shift_div,
          value.dead_post,
          value.dead_pre,
          1'b0,
          value.capture,
          2'd0,
          value.stop_on_fail,
          value.mode
        };
      end
      1: return DATA_W'(value.shift_len);
      2: return DATA_W'(value.patterns);
      3: return DATA_W'(value.interval);
      4: return {value.ack_timeout, value.reset_cycles, value.settle};
      default: return DATA_W'(value.stream_timeout);
    endcase
  endfunction

  // Transfer phases
  typedef enum logic [1:0] {
    PH_IDLE,
    PH_ACCESS,
    PH_DONE
  } phase_e;

  phase_e phase_q;
  logic   access_go;

  assign access_go = (phase_q == PH_ACCESS) && psel_i && penable_i;

  // Capture the address as one-hot fields: its 64-byte page, the 16-byte group in the page and
  // the word in the group. Every register word is then an AND of three flops, which keeps the
  // select logic in front of the thousand table bits shallow.
  localparam int unsigned NUM_PAGES = 3;
  localparam int unsigned SIG_PAGE = int'(REG_EXP_SIG) / 16;
  localparam int unsigned SIG_PAGES = (NUM_SIGS + 3) / 4;

  logic                                 aligned_q;
  logic [ NUM_PAGES-1:0]                page_q;
  logic [ SIG_PAGES-1:0]                sig_page_q;
  logic [           3:0]                group_q;
  logic [           3:0]                word_q;

  // Decode the captured address
  logic                                 aligned;
  logic                                 fixed_hit;
  logic                                 seed_hit;
  logic                                 fail_hit;
  logic                                 mask_hit;
  logic                                 sig_hit;
  logic                                 cfg_reg;
  logic                                 xfer_error;

  // Select one word in each region
  logic [ NUM_FIXED-1:0]                fixed_sel;
  logic [SEED_WORDS-1:0]                seed_sel;
  logic [ SIG_WORDS-1:0]                fail_sel;
  logic [MASK_WORDS-1:0]                mask_sel;
  logic [  NUM_SIGS-1:0][SIG_WORDS-1:0] sig_sel;

  for (genvar i = 0; i < NUM_FIXED; i++) begin : g_fixed_sel
    assign fixed_sel[i] = page_q[i/16] && group_q[(i/4)%4] && word_q[i%4];
  end

  for (genvar w = 0; w < SEED_WORDS; w++) begin : g_seed_sel
    localparam int unsigned INDEX = int'(REG_SEED) + w;

    assign seed_sel[w] = page_q[INDEX/16] && group_q[(INDEX/4)%4] && word_q[INDEX%4];
  end

  for (genvar w = 0; w < SIG_WORDS; w++) begin : g_fail_sel
    localparam int unsigned INDEX = int'(REG_FAIL_SIG) + w;

    assign fail_sel[w] = page_q[INDEX/16] && group_q[(INDEX/4)%4] && word_q[INDEX%4];
  end

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask_sel
    localparam int unsigned INDEX = int'(REG_MASK) + w;

    assign mask_sel[w] = page_q[INDEX/16] && group_q[(INDEX/4)%4] && word_q[INDEX%4];
  end

  for (genvar s = 0; s < NUM_SIGS; s++) begin : g_sig_sel
    for (genvar w = 0; w < SIG_WORDS; w++) begin : g_word
      assign sig_sel[s][w] = sig_page_q[s/4] && group_q[s%4] && word_q[w];
    end
  end

  assign aligned = aligned_q;
  assign fixed_hit = |fixed_sel;
  assign seed_hit = |seed_sel;
  assign fail_hit = |fail_sel;
  assign mask_hit = |mask_sel;
  assign sig_hit = |sig_sel;
  assign cfg_reg = (|fixed_sel[int'(REG_STREAM_TIMEOUT):int'(REG_CFG)]) || seed_hit || mask_hit || sig_hit;
  assign xfer_error = !aligned || !(fixed_hit || seed_hit || fail_hit || mask_hit || sig_hit) ||
      (pwrite_i && !pprot_i[0]);

  // Hold the register fields
  obl_cfg_t                                                cfg_q;
  logic     [   SEED_WORDS-1:0][   DATA_W-1:0]             seed_q;
  logic     [   NUM_CHAINS-1:0]                            mask_q;
  logic     [     NUM_SIGS-1:0][SIG_WORDS-1:0][DATA_W-1:0] sigs_q;
  logic     [  OBL_NUM_IRQ-1:0]                            irq_status_q;
  logic     [  OBL_NUM_IRQ-1:0]                            irq_enable_q;
  word_t                                                   count_q      [NUM_COUNTS];

  // Lay the tables out as register words
  word_t    [NUM_CFG_WORDS-1:0]                            cfg_words;
  word_t    [   MASK_WORDS-1:0]                            mask_words;

  for (genvar i = 0; i < NUM_CFG_WORDS; i++) begin : g_cfg_words
    assign cfg_words[i] = cfg_word(cfg_q, i);
  end

  assign mask_words = MASK_BITS'(mask_q);

  // Show the session status. ctl.result is NONE from the CHECK cycle of a session until its done
  // strobe, which is when done_o is low, so DONE and PASS are decoded from it.
  logic  status_done;
  logic  status_pass;
  word_t status_word;

  assign status_done = (ctl.result != OBL_RESULT_NONE);
  assign status_pass = (ctl.result == OBL_RESULT_PASSED);
  assign status_word = {21'd0, ctl.result, 1'b0, ctl.phase, 1'b0, status_pass, status_done, ctl.busy};

  // Lay out the fixed register words, with CTRL at 0
  word_t fixed_words[NUM_FIXED];

  always_comb begin
    for (int unsigned i = 0; i < NUM_FIXED; i++) fixed_words[i] = '0;
    fixed_words[int'(REG_ID)] = OBL_ID;
    fixed_words[int'(REG_CAPS0)] = CAPS0_VALUE;
    fixed_words[int'(REG_CAPS1)] = CAPS1_VALUE;
    fixed_words[int'(REG_STATUS)] = status_word;
    fixed_words[int'(REG_IRQ_STATUS)] = DATA_W'(irq_status_q);
    fixed_words[int'(REG_IRQ_ENABLE)] = DATA_W'(irq_enable_q);
    fixed_words[int'(REG_APPLIED)] = DATA_W'(ctl.applied);
    fixed_words[int'(REG_CYCLES)] = ctl.cycles;
    fixed_words[int'(REG_CHECKPOINTS)] = {11'd0, ctl.first_fail, 3'd0, ctl.failed, 3'd0, ctl.compared};
    fixed_words[int'(REG_SESSIONS)] = count_q[CNT_SESSIONS];
    fixed_words[int'(REG_FAILS)] = count_q[CNT_FAILS];
    fixed_words[int'(REG_ABORTS)] = count_q[CNT_ABORTS];
  end

  // OR the selected word of every region together. A one-hot AND-OR costs far less than the
  // multiplexer trees of indexed reads, because no library cell is a 2:1 multiplexer.
  word_t read_data;

  always_comb begin
    read_data = '0;
    for (int unsigned i = 0; i < NUM_FIXED; i++) read_data |= fixed_words[i] & {DATA_W{fixed_sel[i]}};
    for (int unsigned i = 0; i < NUM_CFG_WORDS; i++) begin
      read_data |= cfg_words[i] & {DATA_W{fixed_sel[int'(REG_CFG)+i]}};
    end
    for (int unsigned w = 0; w < SEED_WORDS; w++) read_data |= seed_q[w] & {DATA_W{seed_sel[w]}};
    for (int unsigned w = 0; w < SIG_WORDS; w++) begin
      read_data |= ctl.fail_sig[DATA_W*w+:DATA_W] & {DATA_W{fail_sel[w]}};
    end
    for (int unsigned w = 0; w < MASK_WORDS; w++) read_data |= mask_words[w] & {DATA_W{mask_sel[w]}};
    for (int unsigned s = 0; s < NUM_SIGS; s++) begin
      for (int unsigned w = 0; w < SIG_WORDS; w++) read_data |= sigs_q[s][w] & {DATA_W{sig_sel[s][w]}};
    end
  end

  // Step the transfer. The address is taken in the setup cycle, or in the first cycle out of
  // reset for a transfer already in its access phase, so that transfer is taken up again.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      phase_q <= PH_IDLE;
    end else begin
      unique case (phase_q)
        PH_IDLE:   phase_q <= psel_i ? PH_ACCESS : PH_IDLE;
        PH_ACCESS: phase_q <= access_go ? PH_DONE : PH_IDLE;
        default:   phase_q <= PH_IDLE;
      endcase
    end
  end

  // The address fields are data that phase_q qualifies, so they are not reset
  always_ff @(posedge clk_i) begin
    if ((phase_q == PH_IDLE) && psel_i) begin
      aligned_q <= (paddr_i[1:0] == 2'b00);
      for (int unsigned p = 0; p < NUM_PAGES; p++) begin
        page_q[p] <= (paddr_i[OBL_APB_ADDR_W-1:6] == 6'(p));
      end
      for (int unsigned p = 0; p < SIG_PAGES; p++) begin
        sig_page_q[p] <= (paddr_i[OBL_APB_ADDR_W-1:6] == 6'(SIG_PAGE + p));
      end
      for (int unsigned g = 0; g < 4; g++) begin
        group_q[g] <= (paddr_i[5:4] == 2'(g));
        word_q[g]  <= (paddr_i[3:2] == 2'(g));
      end
    end
  end

  // Register the answer for the completing cycle, and 0 in every other cycle
  logic  read_take;
  logic  pslverr_q;
  word_t prdata_q;

  assign read_take = access_go && !xfer_error && !pwrite_i;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pslverr_q <= access_go && xfer_error;
      prdata_q  <= read_take ? read_data : '0;
    end
  end

  // Register the write for the completing cycle, the only cycle in which write_q is high. The
  // address fields hold until then.
  logic write_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q <= 1'b0;
    end else begin
      write_q <= access_go && pwrite_i && !xfer_error;
    end
  end

  // Refuse a configuration write that completes while a session runs. The session can turn
  // busy in the completing cycle itself, so the error is decided there and not a cycle early.
  logic cfg_refused;

  assign cfg_refused = write_q && cfg_reg && ctl.busy;
  assign pready_o    = (phase_q == PH_DONE) && rst_ni;
  assign pslverr_o   = pready_o && (pslverr_q || cfg_refused);
  assign prdata_o    = prdata_q;

  // Apply writes in the cycle where pready_o is high, with the data still on the bus. A CFG word
  // takes cfg_mask, which is empty while a session runs.
  word_t write_mask;
  word_t cfg_mask;

  assign write_mask = write_q ? strobe_mask(pstrb_i) : '0;
  assign cfg_mask   = ctl.busy ? '0 : write_mask;

  // Merge the strobed bytes into the configuration words
  word_t [NUM_CFG_WORDS-1:0] cfg_next;

  for (genvar i = 0; i < NUM_CFG_WORDS; i++) begin : g_cfg_next
    assign cfg_next[i] = merge_bytes(cfg_words[i], pwdata_i, cfg_mask & {DATA_W{fixed_sel[int'(REG_CFG)+i]}});
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cfg_q <= DEFAULT_CFG;
    end else begin
      cfg_q.mode           <= cfg_next[0][0];
      cfg_q.stop_on_fail   <= cfg_next[0][1];
      cfg_q.capture        <= cfg_next[0][6:4];
      cfg_q.dead_pre       <= cfg_next[0][11:8];
      cfg_q.dead_post      <= cfg_next[0][15:12];
      cfg_q.shift_div      <= cfg_next[0][20:16];
      cfg_q.init_steps     <= cfg_next[0][27:24];
      cfg_q.shift_len      <= cfg_next[1][OBL_SHIFT_W-1:0];
      cfg_q.patterns       <= cfg_next[2][OBL_PATTERN_W-1:0];
      cfg_q.interval       <= cfg_next[3][OBL_PATTERN_W-1:0];
      cfg_q.settle         <= cfg_next[4][7:0];
      cfg_q.reset_cycles   <= cfg_next[4][15:8];
      cfg_q.ack_timeout    <= cfg_next[4][31:16];
      cfg_q.stream_timeout <= cfg_next[5][15:0];
    end
  end

  // Write the seed, mask and signature words by byte
  for (genvar w = 0; w < SEED_WORDS; w++) begin : g_seed
    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        seed_q[w] <= DEFAULT_SEED[DATA_W*w+:DATA_W];
      end else begin
        seed_q[w] <= merge_bytes(seed_q[w], pwdata_i, cfg_mask & {DATA_W{seed_sel[w]}});
      end
    end
  end

  for (genvar w = 0; w < MASK_WORDS; w++) begin : g_mask
    localparam int unsigned BITS = (NUM_CHAINS - DATA_W * w < DATA_W) ? NUM_CHAINS - DATA_W * w : DATA_W;

    logic [BITS-1:0] load;

    assign load = cfg_mask[BITS-1:0] & {BITS{mask_sel[w]}};

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        mask_q[DATA_W*w+:BITS] <= DEFAULT_MASK[DATA_W*w+:BITS];
      end else begin
        mask_q[DATA_W*w+:BITS] <= (mask_q[DATA_W*w+:BITS] & ~load) | (pwdata_i[BITS-1:0] & load);
      end
    end
  end

  for (genvar s = 0; s < NUM_SIGS; s++) begin : g_sig
    for (genvar w = 0; w < SIG_WORDS; w++) begin : g_word
      always_ff @(posedge clk_i) begin
        if (!rst_ni) begin
          sigs_q[s][w] <= DEFAULT_SIGS[s][DATA_W*w+:DATA_W];
        end else begin
          sigs_q[s][w] <= merge_bytes(sigs_q[s][w], pwdata_i, cfg_mask & {DATA_W{sig_sel[s][w]}});
        end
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

  assign ctrl_write = fixed_sel[int'(REG_CTRL)] && write_mask[0];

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

  assign irq_clear = fixed_sel[int'(REG_IRQ_STATUS)] ? (pwdata_i[OBL_NUM_IRQ-1:0] & write_mask[OBL_NUM_IRQ-1:0]) : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (fixed_sel[int'(REG_IRQ_ENABLE)] && write_mask[0]) ?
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

    assign clear = fixed_sel[int'(REG_SESSIONS)+i] && (write_mask != '0);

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
