// Repair block APB4 register file

module obm_repair_apb
  import obm_repair_pkg::*;
#(
    parameter  int unsigned NUM_MEMS   = 8,
    parameter  int unsigned NUM_SLOTS  = 8,
    parameter  int unsigned FUSE_WORDS = 256,
    parameter  int unsigned CHAIN_DIV  = 4,
    parameter  int unsigned CHAIN_LEN  = 1,
    localparam int unsigned TAW        = obr_table_aw(NUM_MEMS)
) (
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  logic                                       psel_i,
    input  logic                                       penable_i,
    input  logic                                       pwrite_i,
    input  logic                  [OBR_APB_ADDR_W-1:0] paddr_i,
    input  logic                  [              31:0] pwdata_i,
    input  logic                  [               3:0] pstrb_i,
    input  logic                  [               2:0] pprot_i,
    output logic                  [              31:0] prdata_o,
    output logic                                       pready_o,
    output logic                                       pslverr_o,
    output logic                                       irq_o,
           obm_repair_tbl_if.user                      tbl,
           obm_repair_ctl_if.regs                      ctl
);

  localparam int unsigned DATA_W = 32;
  localparam int unsigned WORD_W = 10;
  localparam int unsigned NUM_COUNTS = 6;
  localparam int unsigned WIN_WORD_W = 3;

  typedef logic [DATA_W-1:0] word_t;
  typedef logic [WORD_W-1:0] reg_word_t;

  // Register word addresses
  localparam reg_word_t REG_ID = 10'h000;
  localparam reg_word_t REG_CAPS = 10'h001;
  localparam reg_word_t REG_FUSE_CAPS = 10'h002;
  localparam reg_word_t REG_CHAIN_LEN = 10'h003;
  localparam reg_word_t REG_STATUS = 10'h004;
  localparam reg_word_t REG_CMD = 10'h005;
  localparam reg_word_t REG_UNLOCK = 10'h006;
  localparam reg_word_t REG_IRQ_STATUS = 10'h007;
  localparam reg_word_t REG_IRQ_ENABLE = 10'h008;
  localparam reg_word_t REG_ERR_STATUS = 10'h009;
  localparam reg_word_t REG_FUSE_TIME0 = 10'h00A;
  localparam reg_word_t REG_FUSE_TIME1 = 10'h00B;
  localparam reg_word_t REG_COUNT_FIRST = 10'h00C;
  localparam reg_word_t REG_LAST = REG_COUNT_FIRST + reg_word_t'(NUM_COUNTS - 1);

  // Counter order, also their register order
  localparam int unsigned CNT_ANALYSES = 0;
  localparam int unsigned CNT_UNREPAIRABLE = 1;
  localparam int unsigned CNT_STREAM_ERRORS = 2;
  localparam int unsigned CNT_RECORDS = 3;
  localparam int unsigned CNT_VERIFY_FAILS = 4;
  localparam int unsigned CNT_CHAIN_LOADS = 5;

  // Table window words of one memory
  localparam logic [WIN_WORD_W-1:0] WIN_STATE = 3'd0;
  localparam logic [WIN_WORD_W-1:0] WIN_ROW0 = 3'd1;
  localparam logic [WIN_WORD_W-1:0] WIN_ROW1 = 3'd2;
  localparam logic [WIN_WORD_W-1:0] WIN_IO0 = 3'd3;
  localparam logic [WIN_WORD_W-1:0] WIN_IO1 = 3'd4;

  // Command bits
  localparam int unsigned CMD_CHAIN_LOAD = 0;
  localparam int unsigned CMD_PROGRAM = 1;
  localparam int unsigned CMD_CLEAR = 2;
  localparam int unsigned CMD_W = 3;

  // Defined ERR_STATUS bits
  localparam word_t ERR_MASK = 32'h0307_1F0F;

  localparam word_t CAPS_VALUE = {11'd0, 5'(CHAIN_DIV), 8'(NUM_SLOTS), 8'(NUM_MEMS)};
  localparam word_t FUSE_CAPS_VALUE = {16'd0, 16'(FUSE_WORDS)};
  localparam word_t CHAIN_LEN_VALUE = {16'd0, 16'(CHAIN_LEN)};

  // Expand byte strobes to a bit mask
  function automatic word_t strobe_mask(logic [3:0] strobe);
    word_t mask;
    for (int unsigned b = 0; b < 4; b++) mask[8*b+:8] = {8{strobe[b]}};
    return mask;
  endfunction

  // Format a spare entry of the window
  function automatic word_t spare_word(obr_spare_t spare);
    return {spare.en, spare.in_mem, spare.fused, 15'd0, spare.addr};
  endfunction

  // Transfer phases
  typedef enum logic [2:0] {
    PH_IDLE,
    PH_ACCESS,
    PH_WIN_WAIT,
    PH_WIN_DATA,
    PH_DONE
  } phase_e;

  phase_e                      phase_q;
  logic   [OBR_APB_ADDR_W-1:0] addr_q;
  logic                        access_go;

  assign access_go = (phase_q == PH_ACCESS) && psel_i && penable_i;

  // Decode the captured address
  logic                       aligned;
  logic                       reg_space;
  reg_word_t                  reg_word;
  logic                       reg_hit;
  logic      [ OBR_MEM_W-1:0] win_mem;
  logic      [WIN_WORD_W-1:0] win_word;
  logic                       win_hit;
  logic                       xfer_error;
  logic                       win_read;

  assign aligned = (addr_q[1:0] == 2'b00);
  assign reg_space = !addr_q[OBR_APB_ADDR_W-1];
  assign reg_word = addr_q[OBR_APB_ADDR_W-2:2];
  assign reg_hit = aligned && reg_space && (reg_word <= REG_LAST);
  assign win_mem = addr_q[OBR_APB_ADDR_W-2:5];
  assign win_word = addr_q[4:2];
  assign win_hit = aligned && !reg_space && (32'(win_mem) < NUM_MEMS) && (win_word <= WIN_IO1);
  assign xfer_error = !(reg_hit || win_hit) || (pwrite_i && (!reg_space || !pprot_i[0]));
  assign win_read = win_hit && !pwrite_i;

  // Hold the register fields
  logic             [OBR_NUM_IRQ-1:0] irq_status_q;
  logic             [OBR_NUM_IRQ-1:0] irq_enable_q;
  word_t                              err_status_q;
  obr_fuse_timing_t                   timing_q;
  logic                               unlocked_q;
  word_t                              count_q      [NUM_COUNTS];

  // Select register read data
  word_t                              reg_data;

  always_comb begin
    reg_data = '0;
    if ((reg_word >= REG_COUNT_FIRST) && (reg_word <= REG_LAST)) begin
      reg_data = count_q[3'(reg_word-REG_COUNT_FIRST)];
    end else begin
      unique case (reg_word)
        REG_ID: reg_data = OBR_ID;
        REG_CAPS: reg_data = CAPS_VALUE;
        REG_FUSE_CAPS: reg_data = FUSE_CAPS_VALUE;
        REG_CHAIN_LEN: reg_data = CHAIN_LEN_VALUE;
        REG_STATUS: begin
          reg_data = {ctl.fuse_next, 3'd0, ctl.slots_open, 3'd0, unlocked_q, ctl.ready, ctl.lstate};
        end
        REG_IRQ_STATUS: reg_data = DATA_W'(irq_status_q);
        REG_IRQ_ENABLE: reg_data = DATA_W'(irq_enable_q);
        REG_ERR_STATUS: reg_data = err_status_q;
        REG_FUSE_TIME0: reg_data = {timing_q.gap, timing_q.hold, timing_q.setup, timing_q.read};
        REG_FUSE_TIME1: reg_data = {12'd0, timing_q.retry, timing_q.pulse};
        default: reg_data = '0;
      endcase
    end
  end

  // Select the window word of the fetched row
  word_t win_data;

  always_comb begin
    unique case (win_word)
      WIN_STATE: win_data = DATA_W'(tbl.rdata.state);
      WIN_ROW0:  win_data = spare_word(tbl.rdata.row[0]);
      WIN_ROW1:  win_data = spare_word(tbl.rdata.row[1]);
      WIN_IO0:   win_data = spare_word(tbl.rdata.io[0]);
      default:   win_data = spare_word(tbl.rdata.io[1]);
    endcase
  end

  // Fetch the window row through the table port
  assign tbl.req   = (access_go && !xfer_error && win_read) || (phase_q == PH_WIN_WAIT);
  assign tbl.we    = 1'b0;
  assign tbl.addr  = TAW'(win_mem);
  assign tbl.wdata = '0;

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
          end else if (!xfer_error && win_read) begin
            phase_q <= tbl.gnt ? PH_WIN_DATA : PH_WIN_WAIT;
          end else begin
            phase_q   <= PH_DONE;
            pslverr_q <= xfer_error;
            prdata_q  <= (xfer_error || pwrite_i) ? '0 : reg_data;
          end
        end
        PH_WIN_WAIT: begin
          if (tbl.gnt) begin
            phase_q <= PH_WIN_DATA;
          end
        end
        PH_WIN_DATA: begin
          if (tbl.rvalid) begin
            phase_q   <= PH_DONE;
            pslverr_q <= 1'b0;
            prdata_q  <= win_data;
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

  assign pready_o  = (phase_q == PH_DONE) && rst_ni;
  assign pslverr_o = pslverr_q && pready_o;
  assign prdata_o  = prdata_q;

  // Register the write and the command for the completing cycle
  logic                  write_q;
  reg_word_t             write_word_q;
  logic      [CMD_W-1:0] cmd_q;
  logic                  cmd_multi_q;
  logic                  cmd_write;
  logic                  cmd_multi;

  assign cmd_write = access_go && pwrite_i && !xfer_error && (reg_word == REG_CMD) && (pstrb_i == 4'hF);
  assign cmd_multi = (pwdata_i[CMD_CHAIN_LOAD] && pwdata_i[CMD_PROGRAM]) ||
      (pwdata_i[CMD_CHAIN_LOAD] && pwdata_i[CMD_CLEAR]) || (pwdata_i[CMD_PROGRAM] && pwdata_i[CMD_CLEAR]);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      write_q      <= 1'b0;
      write_word_q <= '0;
      cmd_q        <= '0;
      cmd_multi_q  <= 1'b0;
    end else begin
      write_q      <= access_go && pwrite_i && !xfer_error;
      write_word_q <= reg_word;
      cmd_q        <= (cmd_write && !cmd_multi) ? pwdata_i[CMD_W-1:0] : '0;
      cmd_multi_q  <= cmd_write && cmd_multi;
    end
  end

  // Apply writes in the cycle where pready_o is high, with the data still on the bus
  logic  write_done;
  word_t write_mask;
  logic  full_strobe;

  assign write_done  = write_q && (phase_q == PH_DONE);
  assign write_mask  = strobe_mask(pstrb_i);
  assign full_strobe = (pstrb_i == 4'hF);

  // Gather the event strobes
  obr_err_t                   err_set;
  logic     [OBR_NUM_IRQ-1:0] irq_set;
  logic     [ NUM_COUNTS-1:0] count_inc;

  always_comb begin
    err_set = obr_err_t'((ctl.err_loader | ctl.err_ana) & ERR_MASK);
    err_set.cmd_multi = err_set.cmd_multi || cmd_multi_q;

    irq_set = '0;
    irq_set[OBR_IRQ_DONE] = ctl.evt_done;
    irq_set[OBR_IRQ_UNREPAIRABLE] = ctl.evt_unrepairable;
    irq_set[OBR_IRQ_CHAIN] = err_set.chain_pass1 || err_set.chain_pass2;
    irq_set[OBR_IRQ_PROGRAM] = err_set.pgm_full || err_set.pgm_not_blank || err_set.pgm_denied;
    irq_set[OBR_IRQ_STREAM] = err_set.stream_begin_open || err_set.stream_begin_full ||
        err_set.stream_no_slot || err_set.stream_range;
    irq_set[OBR_IRQ_COMMAND] = err_set.cmd_busy || err_set.cmd_slot_open || err_set.cmd_locked ||
        err_set.cmd_denied || err_set.cmd_multi;

    count_inc = '0;
    count_inc[CNT_ANALYSES] = ctl.evt_analysis;
    count_inc[CNT_UNREPAIRABLE] = ctl.evt_unrepairable;
    count_inc[CNT_STREAM_ERRORS] = (ctl.err_ana != '0);
    count_inc[CNT_RECORDS] = ctl.evt_record;
    count_inc[CNT_VERIFY_FAILS] = ctl.evt_verify_fail;
    count_inc[CNT_CHAIN_LOADS] = ctl.evt_chain_load;
  end

  // Update the status bits. A set wins over a clear of the same bit.
  logic  [OBR_NUM_IRQ-1:0] irq_clear;
  logic  [OBR_NUM_IRQ-1:0] irq_status_next;
  logic  [OBR_NUM_IRQ-1:0] irq_enable_next;
  word_t                   err_clear;

  assign irq_clear = (write_done && (write_word_q == REG_IRQ_STATUS)) ?
      (pwdata_i[OBR_NUM_IRQ-1:0] & write_mask[OBR_NUM_IRQ-1:0]) : '0;
  assign err_clear = (write_done && (write_word_q == REG_ERR_STATUS)) ? (pwdata_i & write_mask) : '0;
  assign irq_status_next = (irq_status_q & ~irq_clear) | irq_set;
  assign irq_enable_next = (write_done && (write_word_q == REG_IRQ_ENABLE) && pstrb_i[0]) ?
      pwdata_i[OBR_NUM_IRQ-1:0] : irq_enable_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      irq_status_q <= '0;
      irq_enable_q <= '0;
      err_status_q <= '0;
      irq_o        <= 1'b0;
    end else begin
      irq_status_q <= irq_status_next;
      irq_enable_q <= irq_enable_next;
      err_status_q <= (err_status_q & ~err_clear) | err_set;
      irq_o        <= |(irq_status_next & irq_enable_next);
    end
  end

  // Write the fuse timing by byte
  logic time0_write;
  logic time1_write;

  assign time0_write = write_done && (write_word_q == REG_FUSE_TIME0);
  assign time1_write = write_done && (write_word_q == REG_FUSE_TIME1);

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      timing_q <= OBR_FUSE_TIMING_RESET;
    end else begin
      if (time0_write && pstrb_i[0]) timing_q.read <= pwdata_i[7:0];
      if (time0_write && pstrb_i[1]) timing_q.setup <= pwdata_i[15:8];
      if (time0_write && pstrb_i[2]) timing_q.hold <= pwdata_i[23:16];
      if (time0_write && pstrb_i[3]) timing_q.gap <= pwdata_i[31:24];
      if (time1_write && pstrb_i[0]) timing_q.pulse[7:0] <= pwdata_i[7:0];
      if (time1_write && pstrb_i[1]) timing_q.pulse[15:8] <= pwdata_i[15:8];
      if (time1_write && pstrb_i[2]) timing_q.retry <= pwdata_i[19:16];
    end
  end

  // Arm and disarm the unlock. Every CMD write disarms it after the strobe cycle in which the
  // loader judges the command.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      unlocked_q <= 1'b0;
    end else if (write_done && (write_word_q == REG_UNLOCK) && full_strobe) begin
      unlocked_q <= (pwdata_i == OBR_UNLOCK_KEY);
    end else if (write_done && (write_word_q == REG_CMD)) begin
      unlocked_q <= 1'b0;
    end
  end

  // Count events. A clear meeting an increment leaves 1.
  for (genvar i = 0; i < NUM_COUNTS; i++) begin : g_count
    logic clear;

    assign clear = write_done && (write_word_q == REG_COUNT_FIRST + reg_word_t'(i)) && (pstrb_i != '0);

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

  // Drive the loader, the analyzer and the fuse controller
  assign ctl.cmd_chain_load = cmd_q[CMD_CHAIN_LOAD];
  assign ctl.cmd_program = cmd_q[CMD_PROGRAM];
  assign ctl.cmd_clear = cmd_q[CMD_CLEAR];
  assign ctl.unlocked = unlocked_q;
  assign ctl.timing = timing_q;

  // Mark the unused protection bits
  logic unused_pprot;
  assign unused_pprot = ^pprot_i[2:1];

endmodule
