// Controller register testbench

`include "obm_apb_host.svh"

module obm_regs_tb
  import obm_pkg::*;
#(
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit FAIL_LOG_EN = 1'b1
);

  localparam int unsigned NUM_ARRAYS = 6;
  localparam obm_table_t DOMAIN = '{0: 0, 1: 1, 2: 1, 3: 7, 4: 2, 5: 0, default: 0};
  localparam int unsigned RADIX = 4;
  localparam int unsigned LOG_DEPTH = 16;
  localparam int unsigned HALF = 5;
  localparam int unsigned WATCHDOG = 400000;
  localparam logic [15:0] GLOBAL = 16'h0000;

  // Clock, reset and the device
  logic clk = 1'b0;
  logic rst_n;
  logic [OBM_NUM_DOMAINS-1:0] irq;

  always #(HALF) clk = ~clk;

  obm_apb_if apb (.clk(clk));
  obm_cmd_if cmd ();
  obm_evt_if evt ();

  obm_ctrl #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .DOMAIN        (DOMAIN),
      .RADIX         (RADIX),
      .EXTENDED_EN   (EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .FAIL_LOG_EN   (FAIL_LOG_EN),
      .FAIL_LOG_DEPTH(LOG_DEPTH)
  ) dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .psel_i   (apb.psel),
      .penable_i(apb.penable),
      .pwrite_i (apb.pwrite),
      .paddr_i  (apb.paddr),
      .pwdata_i (apb.pwdata),
      .pstrb_i  (apb.pstrb),
      .pprot_i  (apb.pprot),
      .prdata_o (apb.prdata),
      .pready_o (apb.pready),
      .pslverr_o(apb.pslverr),
      .irq_o    (irq),
      .cmd      (cmd),
      .evt      (evt)
  );

  obm_apb_host host;
  int unsigned errors = 0;
  longint unsigned cycle = 0;

  function automatic void fail(string text);
    errors++;
    $display("[%0t] ERROR: %s", $time, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %0d errors, stopped at cycle %0d", errors,
                                        cycle));
  endfunction

  function automatic logic [15:0] dom_reg(int unsigned d, logic [11:0] offset);
    return 16'(16'h1000 * (d + 1)) | 16'(offset);
  endfunction

  // Reference model of the results
  typedef struct {
    logic [1:0] state;
    logic [1:0] outcome;
    logic [2:0] cause;
    logic [7:0] mask;
    logic [2:0] pair;
    bit         starved;
    logic [7:0] consec;
  } array_model_t;

  typedef struct {
    logic [6:0]  array;
    logic [2:0]  domain;
    bit          aborted;
    logic [2:0]  pair;
    logic [7:0]  mask;
    logic [31:0] stamp;
  } log_model_t;

  array_model_t        model_array       [     NUM_ARRAYS];
  logic         [31:0] model_count       [OBM_NUM_DOMAINS] [OBM_NUM_COUNTS];
  logic         [ 1:0] model_irq         [OBM_NUM_DOMAINS];
  logic         [ 1:0] model_irq_en      [OBM_NUM_DOMAINS];
  logic         [ 7:0] model_starve_limit[OBM_NUM_DOMAINS];
  log_model_t          model_log         [              $];
  bit                  model_overflow;
  bit                  inflight          [     NUM_ARRAYS];
  int unsigned         starts            [     NUM_ARRAYS];
  logic         [31:0] stamp_count;
  obm_cmd_t            last_config;
  int unsigned         configs = 0;

  task automatic model_reset();
    for (int k = 0; k < NUM_ARRAYS; k++) begin
      model_array[k] = '{
          state: 0,
          outcome: 0,
          cause: 0,
          mask: 0,
          pair: 0,
          starved: 0,
          consec: 0
      };
      inflight[k] = 0;
    end
    for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
      for (int c = 0; c < OBM_NUM_COUNTS; c++) model_count[d][c] = 0;
      model_irq[d] = 0;
      model_irq_en[d] = 0;
      model_starve_limit[d] = 8;
    end
    model_log.delete();
    model_overflow = 0;
  endtask

  function automatic void count_up(int unsigned d, int unsigned c);
    if (model_count[d][c] != 32'hFFFF_FFFF) model_count[d][c]++;
  endfunction

  function automatic void log_push(obm_evt_t e, int unsigned d, logic [31:0] stamp);
    if (!FAIL_LOG_EN) return;
    if (model_log.size() >= LOG_DEPTH) begin
      model_overflow = 1;
      return;
    end
    model_log.push_back('{array: e.array, domain: 3'(d), aborted: (e.kind != EVT_DONE),
                        pair: e.first_pair, mask: e.fail_mask, stamp: stamp});
  endfunction

  // Apply one accepted event to the model
  function automatic void model_event(obm_evt_t e, logic [31:0] stamp);
    int unsigned k = e.array;
    int unsigned d = DOMAIN[k];
    bit          was_starved = model_array[k].starved;
    unique case (e.kind)
      EVT_RESTORING: begin
        model_array[k].state = ASTATE_RESTORING;
        return;
      end
      EVT_DONE: begin
        model_array[k].state   = ASTATE_IDLE;
        model_array[k].outcome = (e.fail_mask != 0) ? OUTCOME_FAIL : OUTCOME_PASS;
        model_array[k].consec  = 0;
        model_array[k].starved = 0;
        count_up(d, COUNT_RUN);
      end
      EVT_ABORTED: begin
        model_array[k].state   = ASTATE_IDLE;
        model_array[k].outcome = OUTCOME_ABORTED;
        model_array[k].cause   = e.cause;
        count_up(d, COUNT_ABORT);
        if (e.cause != CAUSE_BIST_RESET) begin
          if (model_array[k].consec != 8'hFF) model_array[k].consec++;
          if (model_starve_limit[d] != 0 && model_array[k].consec >= model_starve_limit[d])
            model_array[k].starved = 1;
          if (model_array[k].starved && !was_starved) model_irq[d][IRQ_STARVED] = 1;
        end
      end
      default: begin
        model_array[k].state   = ASTATE_PARKED;
        model_array[k].outcome = OUTCOME_ABORTED;
        model_array[k].cause   = e.cause;
        if (model_array[k].consec != 8'hFF) model_array[k].consec++;
        model_array[k].starved = 1;
        if (!was_starved) model_irq[d][IRQ_STARVED] = 1;
        count_up(d, COUNT_ABORT);
      end
    endcase
    model_array[k].mask = e.fail_mask;
    model_array[k].pair = e.first_pair;
    if (e.fail_mask != 0) begin
      count_up(d, COUNT_FAIL);
      model_irq[d][IRQ_FAIL] = 1;
      log_push(e, d, stamp);
    end
  endfunction

  // Apply a completed privileged write to the model
  function automatic void model_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strb);
    int unsigned page = addr[15:12];
    logic [11:0] offset = addr[11:0];
    if (page == 0) begin
      if (offset == REG_LOG_STATUS && strb[1] && data[8]) model_overflow = 0;
      if (offset == REG_LOG_POP && strb[0] && data[0] && model_log.size() > 0)
        void'(model_log.pop_front());
    end else if (page <= OBM_NUM_DOMAINS) begin
      int unsigned d = page - 1;
      if (offset == REG_DCTRL && strb[2]) model_starve_limit[d] = data[23:16];
      if (offset == REG_RUN_COUNT && strb != 0) model_count[d][COUNT_RUN] = 0;
      if (offset == REG_ABORT_COUNT && strb != 0) model_count[d][COUNT_ABORT] = 0;
      if (offset == REG_FAIL_COUNT && strb != 0) model_count[d][COUNT_FAIL] = 0;
      if (offset == REG_IRQ_STATUS && strb[0]) model_irq[d] = model_irq[d] & ~data[1:0];
      if (offset == REG_IRQ_ENABLE && strb[0]) model_irq_en[d] = data[1:0];
    end
  endfunction

  // Watch the links. A write acts in its completion cycle and an event one cycle after it is
  // accepted, and in one cycle the write acts first.
  bit                     pending_valid = 0;
  obm_evt_t               pending_evt;
  logic            [31:0] pending_stamp;
  longint unsigned        clear_cycle = 0;
  longint unsigned        event_cycle = 0;

  always @(posedge clk) begin
    cycle++;
    if (rst_n !== 1'b1) begin
      stamp_count <= 0;
      pending_valid = 0;
    end else begin
      if (apb.psel && apb.penable && apb.pready && apb.pwrite && apb.pprot[0]) begin
        model_write(apb.paddr, apb.pwdata, apb.pstrb);
        if (apb.paddr[15:12] != 0 && apb.pstrb != 0 &&
            apb.paddr[11:0] inside {REG_RUN_COUNT, REG_ABORT_COUNT, REG_FAIL_COUNT})
          clear_cycle = cycle;
      end
      if (pending_valid) begin
        model_event(pending_evt, pending_stamp);
        event_cycle = cycle;
      end
      pending_valid = evt.valid && evt.ready;
      pending_evt   = evt.evt;
      pending_stamp = stamp_count;
      if (evt.valid && evt.ready) inflight[evt.evt.array] = (evt.evt.kind == EVT_RESTORING);
      if (cmd.valid && cmd.cmd.op == CMD_START) begin
        int unsigned k;
        k = cmd.cmd.array;
        if (k >= NUM_ARRAYS) fail($sformatf("START for absent array %0d", k));
        else begin
          if (inflight[k]) fail($sformatf("START for array %0d in flight", k));
          inflight[k] = 1;
          starts[k]++;
          model_array[k].state = ASTATE_RUNNING;
        end
      end
      if (cmd.valid && cmd.cmd.op == CMD_CONFIG) begin
        last_config = cmd.cmd;
        configs++;
      end
      stamp_count <= stamp_count + 1;
    end
    if (cycle > WATCHDOG) $fatal(1, "TEST FAILED: watchdog at cycle %0d", cycle);
  end

  // Hold PREADY low in reset
  always @(negedge clk) begin
    if (rst_n === 1'b0 && apb.pready !== 1'b0) fail("PREADY high in reset");
  end

  // Drive events
  task automatic send(obm_evt_t e);
    @(negedge clk);
    evt.valid = 1'b1;
    evt.evt   = e;
    @(negedge clk);
    evt.valid = 1'b0;
    evt.evt   = '0;
  endtask

  function automatic obm_evt_t make_evt(obm_evt_kind_e kind, int unsigned array, bit failed = 0,
                                        obm_cause_e cause = CAUSE_NONE, logic [7:0] mask = 0);
    obm_evt_t e;
    e.kind = kind;
    e.array = 7'(array);
    e.cause = cause;
    e.fail_mask = mask;
    e.fail = failed;
    e.first_pair = CMP_S1B_S1;
    for (int b = OBM_NUM_CMP - 1; b >= 0; b--) if (mask[b]) e.first_pair = obm_cmp_e'(b);
    return e;
  endfunction

  task automatic wait_cycles(int unsigned n);
    repeat (n) @(negedge clk);
  endtask

  // Make one array due and wait for its START
  task automatic start_array(int unsigned k);
    int unsigned seen = starts[k];
    logic [31:0] bit_k = 32'(1) << k;
    host.write(GLOBAL | REG_ARRAY_DUE, bit_k);
    for (int t = 0; t < 200 && starts[k] == seen; t++) @(negedge clk);
    if (starts[k] == seen) fail($sformatf("no START for array %0d", k));
  endtask

  // Wait for a START that the scheduler sends on its own
  task automatic wait_restart(int unsigned k, int unsigned seen);
    for (int t = 0; t < 200 && starts[k] == seen; t++) @(negedge clk);
    if (starts[k] == seen) fail($sformatf("no retry START for array %0d", k));
  endtask

  task automatic run(obm_evt_t e);
    start_array(e.array);
    send(e);
    wait_cycles(2);
  endtask

  // Preload counters below their top. The flop is written directly at a falling edge,
  // because Verilator 5.052 accepts this hierarchical deposit cleanly, while a force and
  // release of an always_ff variable draws a MULTIDRIVEN warning.
  task automatic preload_count(int unsigned d, obm_count_e c, logic [31:0] value);
    @(negedge clk);
    if (d == 7 && c == COUNT_RUN) dut.u_results.g_domain[7].g_count[COUNT_RUN].count_q = value;
    else if (d == 2 && c == COUNT_ABORT)
      dut.u_results.g_domain[2].g_count[COUNT_ABORT].count_q = value;
    else if (d == 1 && c == COUNT_FAIL)
      dut.u_results.g_domain[1].g_count[COUNT_FAIL].count_q = value;
    else begin
      fail($sformatf("no preload for counter %0d of domain %0d", c, d));
      return;
    end
    model_count[d][c] = value;
  endtask

  task automatic preload_consec(int unsigned k, logic [7:0] value);
    @(negedge clk);
    dut.u_results.consec_q[k] = value;
    model_array[k].consec = value;
  endtask

  // Compare registers with the model
  function automatic logic [31:0] status_word(int unsigned k);
    array_model_t m = model_array[k];
    return {
      1'b0, 3'(DOMAIN[k]), m.consec, m.starved, m.pair, m.mask, 1'b0, m.cause, m.outcome, m.state
    };
  endfunction

  task automatic check_model(string where);
    int unsigned seen = host.errors;
    for (int k = 0; k < NUM_ARRAYS; k++)
      host.check(GLOBAL | (REG_ARRAY_STATUS + 12'(4 * k)), status_word(k), '1, $sformatf(
                 "ARRAY_STATUS[%0d]", k));
    for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
      host.check(dom_reg(d, REG_RUN_COUNT), model_count[d][COUNT_RUN], '1, $sformatf(
                 "RUN_COUNT[%0d]", d));
      host.check(dom_reg(d, REG_ABORT_COUNT), model_count[d][COUNT_ABORT], '1, $sformatf(
                 "ABORT_COUNT[%0d]", d));
      host.check(dom_reg(d, REG_FAIL_COUNT), model_count[d][COUNT_FAIL], '1, $sformatf(
                 "FAIL_COUNT[%0d]", d));
      host.check(dom_reg(d, REG_IRQ_STATUS), 32'(model_irq[d]), '1, $sformatf("IRQ_STATUS[%0d]", d
                 ));
      if (irq[d] !== |(model_irq[d] & model_irq_en[d]))
        fail($sformatf("irq[%0d] is %b", d, irq[d]));
    end
    check_log_head(where);
    if (host.errors != seen) fail($sformatf("model mismatch after %s", where));
    else $display("[%0t] checked: %s", $time, where);
  endtask

  task automatic check_log_head(string where);
    logic [31:0] head0 = 0;
    logic [31:0] head1 = 0;
    if (model_log.size() > 0) begin
      log_model_t h = model_log[0];
      head0 = {1'b1, 7'd0, h.mask, 1'b0, h.pair, h.aborted, h.domain, 1'b0, h.array};
      head1 = h.stamp;
    end
    host.check(GLOBAL | REG_LOG_STATUS, {23'd0, model_overflow, 3'd0, 5'(model_log.size())}, '1, {
               "LOG_STATUS ", where});
    host.check(GLOBAL | REG_LOG_ENTRY0, head0, '1, {"LOG_ENTRY0 ", where});
    host.check(GLOBAL | REG_LOG_ENTRY1, head1, '1, {"LOG_ENTRY1 ", where});
  endtask

  task automatic pop_log();
    host.write(GLOBAL | REG_LOG_POP, 32'h1);
  endtask

  task automatic clear_all();
    for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
      host.write(dom_reg(d, REG_RUN_COUNT), 0);
      host.write(dom_reg(d, REG_ABORT_COUNT), 0);
      host.write(dom_reg(d, REG_FAIL_COUNT), 0);
      host.write(dom_reg(d, REG_IRQ_STATUS), 32'h3);
    end
  endtask

  task automatic apply_reset(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    wait_cycles(cycles);
    model_reset();
    rst_n = 1'b1;
  endtask

  // Sections
  `include "obm_regs_tests.svh"

  initial begin
    if ($test$plusargs("trace")) begin
      $dumpfile("obm_regs_tb.fst");
      $dumpvars(0, obm_regs_tb);
    end
    evt.valid = 1'b0;
    evt.evt = '0;
    rst_n = 1'b0;
    host = new(apb, HALF, "apb");
    host.idle();
    model_reset();
    $display("obm_regs_tb: EXTENDED_EN=%0d FORCED_SLOT_EN=%0d FAIL_LOG_EN=%0d, %0d arrays", EXTENDED_EN,
             FORCED_SLOT_EN, FAIL_LOG_EN, NUM_ARRAYS);

    test_reset_ready();
    test_reset_values();
    test_access();
    test_clamps();
    test_slverr();
    test_strobes();
    test_config();
    test_events();
    test_starve();
    test_irq();
    test_log();
    test_collisions();
    test_saturation();
    test_bist_restore();

    wait_cycles(10);
    errors += host.errors;
    if (errors == 0) $display("TEST PASSED: %0d APB transfers, %0d cycles", host.transfers, cycle);
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
