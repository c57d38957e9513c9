// APB4 register file

module obm_apb_regs
  import obm_pkg::*;
#(
    parameter int unsigned NUM_ARRAYS = 4,
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit FAIL_LOG_EN = 1'b1,
    parameter int unsigned FAIL_LOG_DEPTH = 16,
    parameter int unsigned RADIX = 4
) (
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  logic                                   psel_i,
    input  logic                                   penable_i,
    input  logic                                   pwrite_i,
    input  logic             [ OBM_APB_ADDR_W-1:0] paddr_i,
    input  logic             [               31:0] pwdata_i,
    input  logic             [                3:0] pstrb_i,
    input  logic             [                2:0] pprot_i,
    output logic             [               31:0] prdata_o,
    output logic                                   pready_o,
    output logic                                   pslverr_o,
    output logic             [OBM_NUM_DOMAINS-1:0] irq_o,
           obm_sched_if.regs                       sched,
           obm_res_if.regs                         res
);

  localparam int unsigned ND = OBM_NUM_DOMAINS;
  localparam int unsigned DATA_W = 32;
  localparam int unsigned EN_WORDS = OBM_MAX_ARRAYS / DATA_W;
  localparam int unsigned PAGE_SEL_W = OBM_APB_ADDR_W - OBM_PAGE_W;
  localparam int unsigned STATUS_INDEX_W = OBM_ARRAY_W;
  localparam logic [4:0] CAP_MAX = 5'd16;

  typedef logic [DATA_W-1:0] word_t;

  localparam word_t CAPS_VALUE = {
    8'd0,
    FAIL_LOG_EN ? 8'(FAIL_LOG_DEPTH) : 8'd0,
    4'(RADIX),
    1'b0,
    1'(FAIL_LOG_EN),
    1'(FORCED_SLOT_EN),
    1'(EXTENDED_EN),
    8'(NUM_ARRAYS)
  };

  // Limit a weight or cap field to 1..16
  function automatic logic [4:0] clamp_1_16(logic [4:0] value);
    logic [4:0] result;
    if (value == '0) begin
      result = 5'd1;
    end else if (value > CAP_MAX) begin
      result = CAP_MAX;
    end else begin
      result = value;
    end
    return result;
  endfunction

  // Format an array status word
  function automatic word_t status_word(obm_array_status_t status);
    return {
      1'b0,
      status.domain,
      status.consec_aborts,
      status.starved,
      status.first_pair,
      status.fail_mask,
      1'b0,
      status.cause,
      status.outcome,
      status.state
    };
  endfunction

  // Track the transfer phase
  logic                      pready_q;
  logic                      captured_q;
  logic [OBM_APB_ADDR_W-1:0] addr_q;
  logic                      access_go;

  // The address is taken in the setup cycle and decoded from a flop, so the
  // read mux gets a whole cycle. A transfer whose setup cycle fell in reset
  // waits one cycle more to capture it.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      captured_q <= 1'b0;
      addr_q     <= '0;
    end else begin
      captured_q <= psel_i && !pready_q;
      if (psel_i && !pready_q) begin
        addr_q <= paddr_i;
      end
    end
  end

  assign access_go = psel_i && penable_i && captured_q && !pready_q;

  // Decode the captured address
  logic [    PAGE_SEL_W-1:0] page;
  logic [    OBM_PAGE_W-1:0] offset;
  logic                      aligned;
  logic                      global_page;
  logic                      domain_page;
  logic [  OBM_DOMAIN_W-1:0] domain;
  logic [               1:0] word_index;
  logic [STATUS_INDEX_W-1:0] status_index;
  logic                      status_hit;

  assign page = addr_q[OBM_APB_ADDR_W-1:OBM_PAGE_W];
  assign offset = addr_q[OBM_PAGE_W-1:0];
  assign aligned = (offset[1:0] == 2'b00);
  assign global_page = (page == '0);
  assign domain_page = (page != '0) && (32'(page) <= ND);
  assign domain = OBM_DOMAIN_W'(page - 1'b1);
  assign word_index = offset[3:2];
  assign status_index = offset[2+:STATUS_INDEX_W];
  assign status_hit = (offset[OBM_PAGE_W-1:2+STATUS_INDEX_W] == REG_ARRAY_STATUS[OBM_PAGE_W-1:2+STATUS_INDEX_W]) &&
      (32'(status_index) < NUM_ARRAYS);

  // Hold the register fields
  logic                                           enable_q;
  logic  [       OBM_CAP_W-1:0]                   cap_q;
  logic                                           force_en_q;
  logic  [OBM_FORCE_WAIT_W-1:0]                   force_wait_q;
  logic  [     OBM_STALL_W-1:0]                   stall_limit_q;
  logic  [       OBM_AGE_W-1:0]                   age_limit_q;
  logic  [  OBM_PRESCALE_W-1:0]                   prescale_q;
  logic  [      NUM_ARRAYS-1:0]                   array_en_q;
  logic  [              ND-1:0]                   dom_enable_q;
  logic  [              ND-1:0]                   dom_extended_q;
  logic  [              ND-1:0][OBM_WEIGHT_W-1:0] dom_weight_q;
  logic  [              ND-1:0][OBM_STARVE_W-1:0] starve_limit_q;
  logic  [              ND-1:0][OBM_PERIOD_W-1:0] period_q;
  logic  [              ND-1:0][             1:0] irq_enable_q;

  // Pad per-array bit vectors to whole words
  logic  [  OBM_MAX_ARRAYS-1:0]                   array_en_pad;
  logic  [  OBM_MAX_ARRAYS-1:0]                   due_pad;
  logic  [  OBM_MAX_ARRAYS-1:0]                   inflight_pad;
  word_t                                          status_words   [OBM_MAX_ARRAYS];

  assign array_en_pad = OBM_MAX_ARRAYS'(array_en_q);
  assign due_pad = OBM_MAX_ARRAYS'(sched.due);
  assign inflight_pad = OBM_MAX_ARRAYS'(sched.inflight);

  for (genvar k = 0; k < OBM_MAX_ARRAYS; k++) begin : g_status_word
    if (k < NUM_ARRAYS) begin : g_present
      assign status_words[k] = status_word(res.array_status[k]);
    end else begin : g_absent
      assign status_words[k] = '0;
    end
  end

  // Format the log head
  word_t log_head_word;

  assign log_head_word = {
    res.log_valid,
    7'd0,
    res.log_head.fail_mask,
    1'b0,
    res.log_head.first_pair,
    res.log_head.aborted,
    res.log_head.domain,
    1'b0,
    res.log_head.array
  };

  // Select read data and decide the address is mapped
  word_t read_data;
  logic  mapped;

  always_comb begin
    read_data = '0;
    mapped = 1'b0;
    if (aligned && global_page) begin
      mapped = 1'b1;
      unique case (offset[OBM_PAGE_W-1:4])
        REG_ID[OBM_PAGE_W-1:4]: begin
          unique case (offset[3:2])
            2'd0: read_data = OBM_ID_VALUE;
            2'd1: read_data = CAPS_VALUE;
            2'd2: read_data = {19'd0, cap_q, 7'd0, enable_q};
            default: read_data = {16'd0, force_wait_q, 7'd0, force_en_q};
          endcase
        end
        REG_STALL_LIMIT[OBM_PAGE_W-1:4]: begin
          unique case (offset[3:2])
            2'd0: read_data = {16'd0, stall_limit_q};
            2'd1: read_data = {prescale_q, 8'd0, age_limit_q};
            2'd2: read_data = {23'd0, sched.settling, sched.inflight_count};
            default: read_data = res.timestamp;
          endcase
        end
        REG_LOG_STATUS[OBM_PAGE_W-1:4]: begin
          unique case (offset[3:2])
            2'd0: read_data = {23'd0, res.log_overflow, 3'd0, res.log_count};
            2'd1: read_data = log_head_word;
            2'd2: read_data = res.log_head.timestamp;
            default: read_data = '0;
          endcase
        end
        REG_ARRAY_EN[OBM_PAGE_W-1:4]: read_data = array_en_pad[DATA_W*word_index+:DATA_W];
        REG_ARRAY_DUE[OBM_PAGE_W-1:4]: read_data = due_pad[DATA_W*word_index+:DATA_W];
        REG_ARRAY_INFLIGHT[OBM_PAGE_W-1:4]: read_data = inflight_pad[DATA_W*word_index+:DATA_W];
        default: begin
          mapped = status_hit;
          read_data = status_words[status_index];
        end
      endcase
    end else if (aligned && domain_page) begin
      mapped = (offset[OBM_PAGE_W-1:5] == '0);
      unique case (offset[4:2])
        3'd0: begin
          read_data = {
            8'd0,
            starve_limit_q[domain],
            3'd0,
            dom_weight_q[domain],
            6'd0,
            dom_extended_q[domain],
            dom_enable_q[domain]
          };
        end
        3'd1: read_data = period_q[domain];
        3'd2: read_data = res.count[domain][COUNT_RUN];
        3'd3: read_data = res.count[domain][COUNT_ABORT];
        3'd4: read_data = res.count[domain][COUNT_FAIL];
        3'd5: read_data = {30'd0, res.irq_status[domain]};
        3'd6: read_data = {30'd0, irq_enable_q[domain]};
        default: read_data = {24'd0, sched.dom_inflight[domain]};
      endcase
    end
  end

  // Qualify the write
  logic       write_ok;
  logic       global_write;
  logic       domain_write;
  logic [9:0] global_offset;
  logic [2:0] domain_offset;

  assign write_ok = access_go && pwrite_i && pprot_i[0] && mapped;
  assign global_write = write_ok && global_page;
  assign domain_write = write_ok && domain_page;
  assign global_offset = offset[OBM_PAGE_W-1:2];
  assign domain_offset = offset[4:2];

  // Complete every transfer one cycle after its first access cycle
  logic [DATA_W-1:0] prdata_q;
  logic              pslverr_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pready_q  <= 1'b0;
      pslverr_q <= 1'b0;
      prdata_q  <= '0;
    end else begin
      pready_q  <= access_go;
      pslverr_q <= access_go && (!mapped || (pwrite_i && !pprot_i[0]));
      prdata_q  <= (access_go && !pwrite_i && mapped) ? read_data : '0;
    end
  end

  assign pready_o  = pready_q && rst_ni;
  assign pslverr_o = pslverr_q && pready_o;
  assign prdata_o  = prdata_q;

  // Write global registers
  logic global_sel_ctrl;
  logic global_sel_slot;
  logic global_sel_stall;
  logic global_sel_sched;

  assign global_sel_ctrl  = global_write && (global_offset == REG_CTRL[OBM_PAGE_W-1:2]);
  assign global_sel_slot  = global_write && (global_offset == REG_SLOT_CFG[OBM_PAGE_W-1:2]);
  assign global_sel_stall = global_write && (global_offset == REG_STALL_LIMIT[OBM_PAGE_W-1:2]);
  assign global_sel_sched = global_write && (global_offset == REG_SCHED_CFG[OBM_PAGE_W-1:2]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      enable_q      <= 1'b0;
      cap_q         <= OBM_CAP_RESET;
      force_en_q    <= FORCED_SLOT_EN;
      force_wait_q  <= OBM_FORCE_WAIT_RESET;
      stall_limit_q <= OBM_STALL_LIMIT_RESET;
      age_limit_q   <= OBM_AGE_LIMIT_RESET;
      prescale_q    <= '0;
    end else begin
      if (global_sel_ctrl && pstrb_i[0]) begin
        enable_q <= pwdata_i[0];
      end
      if (global_sel_ctrl && pstrb_i[1]) begin
        cap_q <= clamp_1_16(pwdata_i[12:8]);
      end
      if (global_sel_slot && pstrb_i[0] && FORCED_SLOT_EN) begin
        force_en_q <= pwdata_i[0];
      end
      if (global_sel_slot && pstrb_i[1]) begin
        force_wait_q <= (pwdata_i[15:8] == '0) ? 8'd1 : pwdata_i[15:8];
      end
      if (global_sel_stall && pstrb_i[0]) begin
        stall_limit_q[7:0] <= pwdata_i[7:0];
      end
      if (global_sel_stall && pstrb_i[1]) begin
        stall_limit_q[15:8] <= pwdata_i[15:8];
      end
      if (global_sel_sched && pstrb_i[0]) begin
        age_limit_q <= pwdata_i[7:0];
      end
      if (global_sel_sched && pstrb_i[2]) begin
        prescale_q[7:0] <= pwdata_i[23:16];
      end
      if (global_sel_sched && pstrb_i[3]) begin
        prescale_q[15:8] <= pwdata_i[31:24];
      end
    end
  end

  // Write array enables and due requests
  logic [EN_WORDS-1:0] en_word_sel;
  logic [EN_WORDS-1:0] due_word_sel;

  for (genvar j = 0; j < EN_WORDS; j++) begin : g_word_sel
    assign en_word_sel[j] = global_write && (global_offset == (REG_ARRAY_EN[OBM_PAGE_W-1:2] + 10'(j)));
    assign due_word_sel[j] = global_write && (global_offset == (REG_ARRAY_DUE[OBM_PAGE_W-1:2] + 10'(j)));
  end

  logic [NUM_ARRAYS-1:0] due_set_q;

  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_array_bits
    localparam int unsigned WORD = k / DATA_W;
    localparam int unsigned BIT = k % DATA_W;
    localparam int unsigned BYTE = BIT / 8;

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        array_en_q[k] <= 1'b1;
        due_set_q[k]  <= 1'b0;
      end else begin
        if (en_word_sel[WORD] && pstrb_i[BYTE]) begin
          array_en_q[k] <= pwdata_i[BIT];
        end
        due_set_q[k] <= due_word_sel[WORD] && pstrb_i[BYTE] && pwdata_i[BIT];
      end
    end
  end

  // Write domain registers
  logic [ND-1:0][OBM_NUM_COUNTS-1:0] count_clear_q;
  logic [ND-1:0][               1:0] irq_clear_q;

  for (genvar d = 0; d < ND; d++) begin : g_domain
    logic sel;

    assign sel = domain_write && (domain == OBM_DOMAIN_W'(d));

    always_ff @(posedge clk_i) begin
      if (!rst_ni) begin
        dom_enable_q[d]   <= 1'b0;
        dom_extended_q[d] <= 1'b0;
        dom_weight_q[d]   <= OBM_WEIGHT_RESET;
        starve_limit_q[d] <= OBM_STARVE_LIMIT_RESET;
        period_q[d]       <= '0;
        irq_enable_q[d]   <= '0;
        count_clear_q[d]  <= '0;
        irq_clear_q[d]    <= '0;
      end else begin
        if (sel && (domain_offset == REG_DCTRL[4:2]) && pstrb_i[0]) begin
          dom_enable_q[d]   <= pwdata_i[0];
          dom_extended_q[d] <= pwdata_i[1] && EXTENDED_EN;
        end
        if (sel && (domain_offset == REG_DCTRL[4:2]) && pstrb_i[1]) begin
          dom_weight_q[d] <= clamp_1_16(pwdata_i[12:8]);
        end
        if (sel && (domain_offset == REG_DCTRL[4:2]) && pstrb_i[2]) begin
          starve_limit_q[d] <= pwdata_i[23:16];
        end
        for (int unsigned b = 0; b < 4; b++) begin
          if (sel && (domain_offset == REG_PERIOD[4:2]) && pstrb_i[b]) begin
            period_q[d][8*b+:8] <= pwdata_i[8*b+:8];
          end
        end
        if (sel && (domain_offset == REG_IRQ_ENABLE[4:2]) && pstrb_i[0]) begin
          irq_enable_q[d] <= pwdata_i[1:0];
        end
        count_clear_q[d][COUNT_RUN] <= sel && (domain_offset == REG_RUN_COUNT[4:2]) && (pstrb_i != '0);
        count_clear_q[d][COUNT_ABORT] <= sel && (domain_offset == REG_ABORT_COUNT[4:2]) && (pstrb_i != '0);
        count_clear_q[d][COUNT_FAIL] <= sel && (domain_offset == REG_FAIL_COUNT[4:2]) && (pstrb_i != '0);
        irq_clear_q[d] <= (sel && (domain_offset == REG_IRQ_STATUS[4:2]) && pstrb_i[0]) ? pwdata_i[1:0] : 2'b00;
      end
    end

    assign irq_o[d] = |(res.irq_status[d] & irq_enable_q[d]);
  end

  // Pulse the strobes of the global page
  logic config_send_q;
  logic overflow_clear_q;
  logic log_pop_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      config_send_q    <= 1'b0;
      overflow_clear_q <= 1'b0;
      log_pop_q        <= 1'b0;
    end else begin
      config_send_q <= global_sel_slot || global_sel_stall;
      overflow_clear_q <= FAIL_LOG_EN && global_write && (global_offset == REG_LOG_STATUS[OBM_PAGE_W-1:2]) &&
          pstrb_i[1] && pwdata_i[8];
      log_pop_q <= FAIL_LOG_EN && global_write && (global_offset == REG_LOG_POP[OBM_PAGE_W-1:2]) &&
          pstrb_i[0] && pwdata_i[0];
    end
  end

  // Drive the scheduler and the results unit
  assign sched.enable = enable_q;
  assign sched.cap = cap_q;
  assign sched.age_limit = age_limit_q;
  assign sched.prescale = prescale_q;
  assign sched.force_en = force_en_q;
  assign sched.force_wait = force_wait_q;
  assign sched.stall_limit = stall_limit_q;
  assign sched.config_send = config_send_q;
  assign sched.dom_enable = dom_enable_q;
  assign sched.dom_extended = dom_extended_q;
  assign sched.dom_weight = dom_weight_q;
  assign sched.dom_period = period_q;
  assign sched.array_en = array_en_q;
  assign sched.due_set = due_set_q;

  assign res.count_clear = count_clear_q;
  assign res.irq_clear = irq_clear_q;
  assign res.overflow_clear = overflow_clear_q;
  assign res.log_pop = log_pop_q;
  assign res.starve_limit = starve_limit_q;

endmodule
