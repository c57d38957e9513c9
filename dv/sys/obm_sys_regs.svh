// Register, interrupt and build option tests

// Expected CAPS of this build
function automatic logic [31:0] caps_value();
  return {
    8'h0,
    FAIL_LOG_EN ? 8'(FAIL_LOG_DEPTH) : 8'h0,
    4'(RADIX),
    1'b0,
    FAIL_LOG_EN,
    FORCED_SLOT_EN,
    EXTENDED_EN,
    8'(NUM_ARRAYS)
  };
endfunction

function automatic logic [31:0] array_status_reset(int unsigned k);
  return {1'b0, 3'(DOMAIN[k]), 28'h0};
endfunction

// Check the first transfer after a bist reset and PREADY during the reset
task automatic check_reset_access();
  obm_apb_result_t result;
  logic [31:0] first;
  logic [31:0] second;
  longint unsigned release_cycle;
  longint unsigned done_cycle;

  $display("[%0t] APB during and after bist reset", $time);
  @(negedge clk);
  bist_rst_n = 1'b0;
  cycles(2);
  host.expect_waits = -1;
  fork
    begin
      host.xfer(1'b0, greg(REG_ID), '0, 4'h0, 3'b001, result);
      done_cycle = cycle;
    end
    begin
      cycles(12);
      bist_rst_n = 1'b1;
      release_cycle = cycle;
    end
  join
  host.expect_waits = 1;
  if (result.waits < 11)
    fail($sformatf("transfer across bist reset waited %0d cycles", result.waits));
  if (result.rdata !== OBM_ID_VALUE) fail($sformatf("ID across reset reads %08h", result.rdata));
  $display("[%0t] transfer across reset: %0d wait states, PREADY in cycle %0d after release",
           $time, result.waits, done_cycle - release_cycle);
  if (done_cycle - release_cycle != 3)
    fail($sformatf(
         "transfer across the release completes in cycle %0d after it, the third expected",
         done_cycle - release_cycle
         ));

  // Setup phase in the first cycle after release
  @(negedge clk);
  bist_rst_n = 1'b0;
  cycles(4);
  bist_rst_n = 1'b1;
  host.align();
  rd(greg(REG_TIMESTAMP), first);
  rd(greg(REG_TIMESTAMP), second);
  if (first !== 32'd1)
    fail($sformatf("first TIMESTAMP after release reads %0d, 1 expected", first));
  if (second - first !== 32'd3)
    fail($sformatf("back-to-back TIMESTAMP reads %0d then %0d, 3 apart expected", first, second));
endtask

// Reset values of every register of both page kinds
task automatic check_reset_values();
  $display("[%0t] reset values", $time);
  host.check(greg(REG_ID), OBM_ID_VALUE, '1, "ID");
  host.check(greg(REG_CAPS), caps_value(), '1, "CAPS");
  host.check(greg(REG_CTRL), ctrl_value(0, 4), '1, "CTRL");
  host.check(greg(REG_SLOT_CFG), {16'h0, 8'd32, 7'h0, FORCED_SLOT_EN}, '1, "SLOT_CFG");
  host.check(greg(REG_STALL_LIMIT), 32'd4096, '1, "STALL_LIMIT");
  host.check(greg(REG_SCHED_CFG), 32'h0000_00FF, '1, "SCHED_CFG");
  host.check(greg(REG_LOG_STATUS), 32'h0, '1, "LOG_STATUS");
  host.check(greg(REG_LOG_ENTRY0), 32'h0, '1, "LOG_ENTRY0");
  host.check(greg(REG_LOG_ENTRY1), 32'h0, '1, "LOG_ENTRY1");
  host.check(greg(REG_LOG_POP), 32'h0, '1, "LOG_POP");
  for (int j = 0; j < 4; j++) begin
    host.check(greg(REG_ARRAY_EN + 12'(4 * j)), j == 0 ? all_arrays() : 32'h0, '1, "ARRAY_EN");
    host.check(greg(REG_ARRAY_DUE + 12'(4 * j)), 32'h0, '1, "ARRAY_DUE");
    host.check(greg(REG_ARRAY_INFLIGHT + 12'(4 * j)), 32'h0, '1, "ARRAY_INFLIGHT");
  end
  for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    host.check(greg(REG_ARRAY_STATUS + 12'(4 * k)), array_status_reset(k), '1, "ARRAY_STATUS");
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    host.check(dreg(d, REG_DCTRL), 32'h0008_0100, '1, "DCTRL");
    host.check(dreg(d, REG_PERIOD), 32'h0, '1, "PERIOD");
    host.check(dreg(d, REG_RUN_COUNT), 32'h0, '1, "RUN_COUNT");
    host.check(dreg(d, REG_ABORT_COUNT), 32'h0, '1, "ABORT_COUNT");
    host.check(dreg(d, REG_FAIL_COUNT), 32'h0, '1, "FAIL_COUNT");
    host.check(dreg(d, REG_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS");
    host.check(dreg(d, REG_IRQ_ENABLE), 32'h0, '1, "IRQ_ENABLE");
    host.check(dreg(d, REG_DSTATUS), 32'h0, '1, "DSTATUS");
  end
  if (irq !== 8'h0) fail($sformatf("irq_o %02h after reset", irq));
endtask

// Write a value and check what reads back
task automatic write_check(logic [15:0] addr, logic [31:0] value, logic [31:0] expected,
                           string what);
  wr(addr, value);
  host.check(addr, expected, '1, what);
endtask

// Access types, clamps and reserved bits
task automatic check_access();

  $display("[%0t] access types", $time);

  // Global read-write fields
  write_check(greg(REG_CTRL), 32'hFFFF_FFFF, ctrl_value(1, 16), "CTRL ones");
  write_check(greg(REG_CTRL), 32'h0000_0000, ctrl_value(0, 1), "CTRL zero");
  write_check(greg(REG_CTRL), 32'h0000_0900, ctrl_value(0, 9), "CTRL cap 9");
  write_check(greg(REG_CTRL), ctrl_value(0, 4), ctrl_value(0, 4), "CTRL default");
  write_check(greg(REG_SLOT_CFG), 32'hFFFF_FFFF, {16'h0, 8'hFF, 7'h0, FORCED_SLOT_EN},
              "SLOT_CFG ones");
  write_check(greg(REG_SLOT_CFG), 32'h0, 32'h0000_0100, "SLOT_CFG zero");
  write_check(greg(REG_SLOT_CFG), 32'h0000_2001, {16'h0, 8'd32, 7'h0, FORCED_SLOT_EN},
              "SLOT_CFG default");
  write_check(greg(REG_STALL_LIMIT), 32'hFFFF_FFFF, 32'h0000_FFFF, "STALL_LIMIT ones");
  write_check(greg(REG_STALL_LIMIT), 32'd4096, 32'd4096, "STALL_LIMIT default");
  write_check(greg(REG_SCHED_CFG), 32'hFFFF_FFFF, 32'hFFFF_00FF, "SCHED_CFG ones");
  write_check(greg(REG_SCHED_CFG), 32'h0000_00FF, 32'h0000_00FF, "SCHED_CFG default");

  // Read-only registers ignore writes without error
  wr(greg(REG_ID), 32'h0);
  host.check(greg(REG_ID), OBM_ID_VALUE, '1, "ID after write");
  wr(greg(REG_CAPS), 32'h0);
  host.check(greg(REG_CAPS), caps_value(), '1, "CAPS after write");
  wr(greg(REG_STATUS), 32'hFFFF_FFFF);
  host.check(greg(REG_STATUS), 32'h0, 32'hFF, "STATUS after write");
  wr(greg(REG_ARRAY_INFLIGHT), 32'hFFFF_FFFF);
  host.check(greg(REG_ARRAY_INFLIGHT), 32'h0, '1, "ARRAY_INFLIGHT after write");
  wr(greg(REG_ARRAY_STATUS), 32'hFFFF_FFFF);
  host.check(greg(REG_ARRAY_STATUS), array_status_reset(0), '1, "ARRAY_STATUS after write");
  wr(greg(REG_LOG_ENTRY0), 32'hFFFF_FFFF);
  host.check(greg(REG_LOG_ENTRY0), 32'h0, '1, "LOG_ENTRY0 after write");
  host.check(greg(REG_LOG_POP), 32'h0, '1, "LOG_POP reads 0");

  // Array enables, absent arrays read 0
  for (int j = 0; j < 4; j++) begin
    logic [31:0] present = j == 0 ? all_arrays() : 32'h0;
    write_check(greg(REG_ARRAY_EN + 12'(4 * j)), 32'h0, 32'h0, "ARRAY_EN zero");
    write_check(greg(REG_ARRAY_EN + 12'(4 * j)), 32'hFFFF_FFFF, present, "ARRAY_EN ones");
  end

  // Due bits set by a written 1 and never cleared by a written 0
  write_check(greg(REG_ARRAY_DUE), 32'h0000_0005, 32'h0000_0005 & all_arrays(), "ARRAY_DUE set");
  write_check(greg(REG_ARRAY_DUE), 32'h0000_0000, 32'h0000_0005 & all_arrays(),
              "ARRAY_DUE zero write");
  write_check(greg(REG_ARRAY_DUE), 32'hFFFF_FFFF, all_arrays(), "ARRAY_DUE ones");
  write_check(greg(REG_ARRAY_DUE + 12'h4), 32'hFFFF_FFFF, 32'h0, "ARRAY_DUE[1] absent");

  // Domain pages
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    write_check(dreg(d, REG_DCTRL), 32'hFFFF_FFFF, {
                8'h0, 8'hFF, 3'h0, 5'd16, 6'h0, EXTENDED_EN, 1'b1}, "DCTRL ones");
    write_check(dreg(d, REG_DCTRL), 32'h0, 32'h0000_0100, "DCTRL zero");
    write_check(dreg(d, REG_DCTRL), 32'h0000_0700, 32'h0000_0700, "DCTRL weight 7");
    write_check(dreg(d, REG_DCTRL), 32'h0008_0100, 32'h0008_0100, "DCTRL default");
    write_check(dreg(d, REG_PERIOD), 32'hFFFF_FFFF, 32'hFFFF_FFFF, "PERIOD ones");
    write_check(dreg(d, REG_PERIOD), 32'h0, 32'h0, "PERIOD zero");
    write_check(dreg(d, REG_RUN_COUNT), 32'hFFFF_FFFF, 32'h0, "RUN_COUNT write");
    write_check(dreg(d, REG_ABORT_COUNT), 32'hFFFF_FFFF, 32'h0, "ABORT_COUNT write");
    write_check(dreg(d, REG_FAIL_COUNT), 32'hFFFF_FFFF, 32'h0, "FAIL_COUNT write");
    write_check(dreg(d, REG_IRQ_STATUS), 32'hFFFF_FFFF, 32'h0, "IRQ_STATUS write");
    write_check(dreg(d, REG_IRQ_ENABLE), 32'hFFFF_FFFF, 32'h3, "IRQ_ENABLE ones");
    write_check(dreg(d, REG_IRQ_ENABLE), 32'h0, 32'h0, "IRQ_ENABLE zero");
    write_check(dreg(d, REG_DSTATUS), 32'hFFFF_FFFF, 32'h0, "DSTATUS write");
  end

endtask

// Error responses
task automatic check_errors();
  logic [31:0] data;
  logic [15:0] bad[$];
  obm_apb_result_t result;
  $display("[%0t] PSLVERR cases", $time);

  // Unmapped offsets of the global page, absent array status, unmapped domain offsets, pages 9..15
  bad = '{
      16'h0001,
      16'h0003,
      16'h400A,
      16'h0032,
      16'h0030,
      16'h0034,
      16'h003C,
      16'h0070,
      16'h007C,
      16'h0100,
      16'h0400,
      16'h07FC,
      16'h0FFC
  };
  for (int unsigned k = NUM_ARRAYS; k < OBM_MAX_ARRAYS; k += (k < NUM_ARRAYS + 4 ? 1 : 17))
    bad.push_back(greg(REG_ARRAY_STATUS + 12'(4 * k)));
  bad.push_back(greg(REG_ARRAY_STATUS + 12'(4 * 127)));
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    bad.push_back(dreg(d, 12'h020));
    bad.push_back(dreg(d, 12'h800));
    bad.push_back(dreg(d, 12'hFFC));
  end
  for (int page = 9; page < 16; page++) begin
    bad.push_back(16'(page << 12));
    bad.push_back(16'((page << 12) | 16'h008));
    bad.push_back(16'((page << 12) | 16'hFFC));
  end
  foreach (bad[i]) begin
    host.read(bad[i], data, 1'b1);
    if (data !== 32'h0) fail($sformatf("erroring read of 0x%04h returns %08h", bad[i], data));
    host.write(bad[i], 32'hFFFF_FFFF, 1'b1);
  end

  // Unprivileged writes fail and change nothing, unprivileged reads work
  host.write_strb(greg(REG_CTRL), ctrl_value(1, 9), 4'hF, 3'b000, 1'b1);
  host.write_strb(greg(REG_CTRL), ctrl_value(1, 9), 4'hF, 3'b110, 1'b1);
  host.write_strb(dreg(5, REG_PERIOD), 32'h1234, 4'hF, 3'b010, 1'b1);
  host.write_strb(greg(REG_ID), 32'h1234, 4'hF, 3'b000, 1'b1);
  host.write_strb(greg(REG_ARRAY_DUE), 32'h1, 4'hF, 3'b000, 1'b1);
  host.check(greg(REG_CTRL), ctrl_value(0, 4), '1, "CTRL after unprivileged write");
  host.check(dreg(5, REG_PERIOD), 32'h0, '1, "PERIOD after unprivileged write");
  host.xfer(1'b0, greg(REG_ID), '0, 4'h0, 3'b000, result);
  if (result.slverr || result.rdata !== OBM_ID_VALUE)
    fail($sformatf("unprivileged read: err %0d data %08h", result.slverr, result.rdata));
  host.xfer(1'b0, dreg(7, REG_DCTRL), '0, 4'h0, 3'b110, result);
  if (result.slverr || result.rdata !== 32'h0008_0100)
    fail($sformatf("unprivileged domain read: err %0d data %08h", result.slverr, result.rdata));
endtask

// Partial strobes
task automatic check_strobes();
  $display("[%0t] PSTRB", $time);
  host.write_strb(greg(REG_CTRL), 32'h0000_1F01, 4'b0010, 3'b001);
  host.check(greg(REG_CTRL), ctrl_value(0, 16), '1, "CTRL byte 1 only");
  host.write_strb(greg(REG_CTRL), 32'h0000_0000, 4'b0010, 3'b001);
  host.check(greg(REG_CTRL), ctrl_value(0, 1), '1, "CTRL byte 1 zero");
  host.write_strb(greg(REG_CTRL), 32'h0000_0401, 4'b1101, 3'b001);
  host.check(greg(REG_CTRL), ctrl_value(1, 1), '1, "CTRL byte 0 only");
  host.write_strb(greg(REG_CTRL), ctrl_value(0, 4), 4'hF, 3'b001);
  host.write_strb(greg(REG_SCHED_CFG), 32'h12AB_0033, 4'b0100, 3'b001);
  host.check(greg(REG_SCHED_CFG), 32'h00AB_00FF, '1, "SCHED_CFG byte 2 only");
  host.write_strb(greg(REG_SCHED_CFG), 32'h1200_0000, 4'b1001, 3'b001);
  host.check(greg(REG_SCHED_CFG), 32'h12AB_0000, '1, "SCHED_CFG bytes 3 and 0");
  host.write_strb(greg(REG_SCHED_CFG), 32'h0000_00FF, 4'hF, 3'b001);
  host.write_strb(dreg(2, REG_PERIOD), 32'hA1B2_C3D4, 4'b1010, 3'b001);
  host.check(dreg(2, REG_PERIOD), 32'hA100_C300, '1, "PERIOD bytes 3 and 1");
  host.write_strb(dreg(2, REG_PERIOD), 32'h0, 4'hF, 3'b001);
  host.write_strb(greg(REG_STALL_LIMIT), 32'h0000_00FF, 4'b0001, 3'b001);
  host.check(greg(REG_STALL_LIMIT), 32'h0000_10FF, '1, "STALL_LIMIT byte 0");
  host.write_strb(greg(REG_STALL_LIMIT), 32'd4096, 4'hF, 3'b001);
  host.write_strb(greg(REG_ARRAY_DUE), 32'h0000_0300, 4'b0001, 3'b001);
  host.check(greg(REG_ARRAY_DUE), 32'h0, '1, "ARRAY_DUE unstrobed byte");
  host.write_strb(greg(REG_ARRAY_EN), 32'h0, 4'b0001, 3'b001);
  host.check(greg(REG_ARRAY_EN), all_arrays() & 32'hFFFF_FF00, '1, "ARRAY_EN byte 0 cleared");
  host.write_strb(greg(REG_ARRAY_EN), 32'hFFFF_FFFF, 4'hF, 3'b001);
  host.write_strb(dreg(4, REG_DCTRL), 32'h0003_0000, 4'b0100, 3'b001);
  host.check(dreg(4, REG_DCTRL), 32'h0003_0100, '1, "DCTRL byte 2 only");
  host.write_strb(dreg(4, REG_DCTRL), 32'h0008_0100, 4'hF, 3'b001);
  host.write_strb(dreg(4, REG_DCTRL), 32'h0000_0000, 4'b0010, 3'b001);
  host.check(dreg(4, REG_DCTRL), 32'h0008_0100, '1, "DCTRL weight byte zero");
  host.write_strb(dreg(4, REG_DCTRL), 32'h0008_0100, 4'hF, 3'b001);
endtask

// Make one array fail by a stuck-at fault, returning the mask the reference model predicts
function automatic logic [7:0] inject_saf(int unsigned k, bit extended);
  obm_tb_pkg::fault_t fault;
  obm_tb_pkg::run_result result;
  fault = '{
      kind: obm_tb_pkg::F_SAF,
      vword: DEPTH[k] / 3,
      vbit: 1,
      aword: 0,
      abit: 0,
      avalue: 0,
      vvalue: 1,
      sense: 0,
      on_read: 0
  };
  obm_tb_pkg::rams[k].inject(fault);
  result = obm_tb_pkg::trsmarch_model::run(obm_tb_pkg::rams[k].clone(), extended);
  return result.fail_mask;
endfunction

function automatic logic [2:0] first_pair_of(logic [7:0] mask);
  for (int b = 0; b < 8; b++) if (mask[b]) return 3'(b);
  return 3'd0;
endfunction

// Wait for a domain counter to reach a value
task automatic wait_count(int unsigned d, logic [11:0] offset, int unsigned value,
                          int unsigned limit_cycles, string what);
  logic [31:0] count;
  longint unsigned start = cycle;
  do begin
    rd(dreg(d, offset), count);
    if (count < value) cycles(50);
  end while (count < value && cycle - start < limit_cycles);
  if (count < value)
    fail($sformatf("%s reads %0d after %0d cycles, %0d expected", what, count, limit_cycles, value
         ));
endtask

// Interrupts, counters and the fail log with failing and aborted runs
task automatic check_interrupts();
  int unsigned fail_array;
  int unsigned fail_domain;
  int unsigned abort_array;
  int unsigned abort_domain;
  logic [7:0] mask;
  logic [31:0] data;
  logic [31:0] status;

  // A failing run in one domain, a starving array in another
  fail_array   = 2;
  fail_domain  = DOMAIN[fail_array];
  abort_array  = 4;
  abort_domain = DOMAIN[abort_array];
  $display("[%0t] interrupts: array %0d fails (domain %0d), array %0d starves (domain %0d)", $time,
           fail_array, fail_domain, abort_array, abort_domain);
  mask = inject_saf(fail_array, 1'b0);
  if (mask == 0) fail("reference model predicts no fail for the stuck-at fault");
  wr(greg(REG_ARRAY_EN), (32'h1 << fail_array));
  wr(dreg(fail_domain, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(abort_domain, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(fail_domain, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(dreg(fail_domain, REG_IRQ_ENABLE), 32'h1);
  wr(greg(REG_ARRAY_DUE), 32'h1 << fail_array);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  wait_count(fail_domain, REG_RUN_COUNT, 1, 20 * DEPTH[fail_array] + 2000, "RUN_COUNT");
  cycles(4);
  host.check(dreg(fail_domain, REG_RUN_COUNT), 1, '1, "RUN_COUNT after a failing run");
  host.check(dreg(fail_domain, REG_FAIL_COUNT), 1, '1, "FAIL_COUNT after a failing run");
  host.check(dreg(fail_domain, REG_ABORT_COUNT), 0, '1, "ABORT_COUNT after a failing run");
  host.check(dreg(fail_domain, REG_IRQ_STATUS), 32'h1, '1, "IRQ_STATUS after a failing run");
  host.check(greg(REG_ARRAY_STATUS + 12'(4 * fail_array)), {
             1'b0, 3'(fail_domain), 8'h0, 1'b0, first_pair_of(mask), mask, 1'b0, 3'h0, 2'd2, 2'd0},
             '1, "ARRAY_STATUS after a failing run");
  if (irq !== 8'(1 << fail_domain))
    fail($sformatf("irq_o %02h, only domain %0d expected", irq, fail_domain));
  if (FAIL_LOG_EN) begin
    host.check(greg(REG_LOG_STATUS), 32'h1, '1, "LOG_STATUS after one fail");
    host.check(
        greg(REG_LOG_ENTRY0), {
        1'b1, 7'h0, mask, 1'b0, first_pair_of(mask), 1'b0, 3'(fail_domain), 1'b0, 7'(fail_array)},
        '1, "LOG_ENTRY0");
    rd(greg(REG_LOG_ENTRY1), data);
    rd(greg(REG_TIMESTAMP), status);
    if (data == 0 || data > status) fail($sformatf("log timestamp %0d, now %0d", data, status));

    // Pop needs strobe 0 and data bit 0
    host.write_strb(greg(REG_LOG_POP), 32'h1, 4'b1110, 3'b001);
    host.check(greg(REG_LOG_STATUS), 32'h1, '1, "LOG_STATUS after unstrobed pop");
    wr(greg(REG_LOG_POP), 32'h2);
    host.check(greg(REG_LOG_STATUS), 32'h1, '1, "LOG_STATUS after pop with bit 0 low");
    wr(greg(REG_LOG_POP), 32'h1);
    host.check(greg(REG_LOG_STATUS), 32'h0, '1, "LOG_STATUS after pop");
    host.check(greg(REG_LOG_ENTRY0), 32'h0, 32'h8000_0000, "LOG_ENTRY0 valid after pop");
    wr(greg(REG_LOG_POP), 32'h1);
    host.check(greg(REG_LOG_STATUS), 32'h0, '1, "LOG_STATUS after pop of an empty log");
  end

  // W1C needs its byte strobed, interrupt falls with the status
  host.write_strb(dreg(fail_domain, REG_IRQ_STATUS), 32'h3, 4'b1110, 3'b001);
  host.check(dreg(fail_domain, REG_IRQ_STATUS), 32'h1, '1, "IRQ_STATUS after unstrobed W1C");
  wr(dreg(fail_domain, REG_IRQ_ENABLE), 32'h0);
  if (irq !== 8'h0) fail($sformatf("irq_o %02h with the enable clear", irq));
  wr(dreg(fail_domain, REG_IRQ_ENABLE), 32'h1);
  if (irq !== 8'(1 << fail_domain)) fail($sformatf("irq_o %02h after enable", irq));
  wr(dreg(fail_domain, REG_IRQ_STATUS), 32'h1);
  host.check(dreg(fail_domain, REG_IRQ_STATUS), 32'h0, '1, "IRQ_STATUS after W1C");
  if (irq !== 8'h0) fail($sformatf("irq_o %02h after W1C", irq));

  // Counters clear on any strobe
  host.write_strb(dreg(fail_domain, REG_FAIL_COUNT), 32'h0, 4'b0100, 3'b001);
  host.check(dreg(fail_domain, REG_FAIL_COUNT), 32'h0, '1, "FAIL_COUNT cleared by byte 2");
  host.write_strb(dreg(fail_domain, REG_RUN_COUNT), 32'h0, 4'b0000, 3'b001);
  host.check(dreg(fail_domain, REG_RUN_COUNT), 32'h1, '1,
             "RUN_COUNT after a write without strobes");
  wr(dreg(fail_domain, REG_RUN_COUNT), 32'h5);
  host.check(dreg(fail_domain, REG_RUN_COUNT), 32'h0, '1, "RUN_COUNT cleared");
  obm_tb_pkg::rams[fail_array].clear_faults();
  wr(dreg(fail_domain, REG_DCTRL), dctrl_value(0, 0, 1, 8));

  // Soft aborts with STARVE_LIMIT 2: starved on the second abort
  $display("[%0t] starvation by soft aborts", $time);
  wr(dreg(abort_domain, REG_DCTRL), dctrl_value(1, 0, 1, 2));
  wr(dreg(abort_domain, REG_IRQ_ENABLE), 32'h2);
  for (int attempt = 0; attempt < 2; attempt++) begin
    wr(greg(REG_ARRAY_EN), (32'h1 << abort_array));
    wr(greg(REG_ARRAY_DUE), 32'h1 << abort_array);
    do rd(greg(REG_ARRAY_INFLIGHT), data); while (!data[abort_array]);
    cycles(100);
    wr(greg(REG_ARRAY_EN), 32'h0);
    do rd(greg(REG_ARRAY_INFLIGHT), data); while (data[abort_array]);
    rd(greg(REG_ARRAY_STATUS + 12'(4 * abort_array)), status);
    if (status[3:2] != 2'd3 || status[6:4] != 3'd2 || status[27:20] != 8'(attempt + 1) ||
        status[19] != (attempt == 1))
      fail($sformatf("ARRAY_STATUS %08h after soft abort %0d", status, attempt + 1));
    host.check(dreg(abort_domain, REG_IRQ_STATUS), attempt == 1 ? 32'h2 : 32'h0, '1,
               "IRQ_STATUS after soft abort");
  end
  host.check(dreg(abort_domain, REG_ABORT_COUNT), 32'h2, '1, "ABORT_COUNT after soft aborts");
  if (irq !== 8'(1 << abort_domain)) fail($sformatf("irq_o %02h after starving", irq));

  // A completed run clears the starved mark
  wr(greg(REG_ARRAY_EN), (32'h1 << abort_array));
  wr(greg(REG_ARRAY_DUE), 32'h1 << abort_array);
  wait_count(abort_domain, REG_RUN_COUNT, 1, 20 * DEPTH[abort_array] + 2000, "RUN_COUNT");
  cycles(4);
  rd(greg(REG_ARRAY_STATUS + 12'(4 * abort_array)), status);
  if (status[3:2] != 2'd1 || status[19] || status[27:20] != 0)
    fail($sformatf("ARRAY_STATUS %08h after a passing run", status));
  host.check(dreg(abort_domain, REG_IRQ_STATUS), 32'h2, '1, "STARVED stays until cleared");
  wr(dreg(abort_domain, REG_IRQ_STATUS), 32'h2);
  if (irq !== 8'h0) fail($sformatf("irq_o %02h at the end", irq));
  quiesce();
endtask

// Fill the fail log past its depth
task automatic check_log_overflow();
  int unsigned k = 14;
  int unsigned d = DOMAIN[k];
  logic [7:0] mask;
  logic [31:0] status;
  logic [31:0] previous;
  logic [31:0] stamp;
  if (!FAIL_LOG_EN) return;
  $display("[%0t] fail log overflow on array %0d", $time, k);
  mask = inject_saf(k, 1'b0);
  wr(greg(REG_ARRAY_EN), 32'h1 << k);
  wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, 1, 0));
  wr(dreg(d, REG_PERIOD), 32'h0);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  wait_count(d, REG_FAIL_COUNT, FAIL_LOG_DEPTH + 2, (FAIL_LOG_DEPTH + 3) * (20 * DEPTH[k] + 200),
             "FAIL_COUNT");
  wr(dreg(d, REG_DCTRL), dctrl_value(0, 0, 1, 0));
  quiesce();
  rd(greg(REG_LOG_STATUS), status);
  if (status != {23'h0, 1'b1, 3'h0, 5'(FAIL_LOG_DEPTH)})
    fail($sformatf("LOG_STATUS %08h after %0d fails", status, FAIL_LOG_DEPTH + 2));

  // Entries in order, overflow sticky until cleared
  previous = 0;
  for (int i = 0; i < FAIL_LOG_DEPTH; i++) begin
    host.check(greg(REG_LOG_ENTRY0), {
               1'b1, 7'h0, mask, 1'b0, first_pair_of(mask), 1'b0, 3'(d), 1'b0, 7'(k)}, '1,
               "LOG_ENTRY0 of a full log");
    rd(greg(REG_LOG_ENTRY1), stamp);
    if (i > 0 && stamp <= previous) fail($sformatf("log timestamps %0d then %0d", previous, stamp));
    previous = stamp;
    wr(greg(REG_LOG_POP), 32'h1);
  end
  host.check(greg(REG_LOG_STATUS), 32'h100, '1, "LOG_STATUS emptied, overflow kept");
  wr(greg(REG_LOG_STATUS), 32'h1F);
  host.check(greg(REG_LOG_STATUS), 32'h100, '1, "OVERFLOW after writing COUNT bits");
  wr(greg(REG_LOG_STATUS), 32'h100);
  host.check(greg(REG_LOG_STATUS), 32'h0, '1, "OVERFLOW cleared");
  obm_tb_pkg::rams[k].clear_faults();
endtask

task automatic test_regs();
  start_clean();
  check_reset_access();
  wait_settled();
  check_reset_values();
  check_strobes();
  check_access();
  check_errors();
  bist_reset();
  wait_settled();
  check_reset_values();
  check_interrupts();
  check_log_overflow();
endtask

// Build options at 0: registers show the features absent
task automatic test_options();
  logic [31:0] data;
  start_clean();
  wait_settled();
  check_reset_values();
  $display("[%0t] options EXTENDED_EN %0d FORCED_SLOT_EN %0d FAIL_LOG_EN %0d", $time, EXTENDED_EN,
           FORCED_SLOT_EN, FAIL_LOG_EN);
  write_check(dreg(0, REG_DCTRL), 32'h0008_0103, {16'h0008, 8'h01, 6'h0, EXTENDED_EN, 1'b1},
              "DCTRL EXTENDED write");
  write_check(greg(REG_SLOT_CFG), 32'h0000_2001, {16'h0, 8'd32, 7'h0, FORCED_SLOT_EN},
              "SLOT_CFG FORCE_EN write");
  wr(dreg(0, REG_DCTRL), 32'h0008_0100);

  // Log registers read 0 without errors
  wr(greg(REG_LOG_POP), 32'h1);
  wr(greg(REG_LOG_STATUS), 32'h100);
  host.check(greg(REG_LOG_STATUS), 32'h0, '1, "LOG_STATUS");

  // A failing run with EXTENDED set: base counts unless the extension is built
  begin
    logic [7:0] mask = inject_saf(0, EXTENDED_EN);
    longint unsigned reads = obm_tb_pkg::rams[0].reads;
    longint unsigned writes = obm_tb_pkg::rams[0].writes;
    wr(greg(REG_ARRAY_EN), 32'h1);
    wr(dreg(0, REG_PERIOD), 32'hFFFF_FFFF);
    wr(dreg(0, REG_DCTRL), dctrl_value(1, 1, 1, 8));
    wr(dreg(0, REG_IRQ_ENABLE), 32'h1);
    wr(greg(REG_ARRAY_DUE), 32'h1);
    wr(greg(REG_CTRL), ctrl_value(1, 4));
    wait_count(0, REG_RUN_COUNT, 1, 30 * DEPTH[0] + 2000, "RUN_COUNT");
    reads  = obm_tb_pkg::rams[0].reads - reads;
    writes = obm_tb_pkg::rams[0].writes - writes;
    $display("run with EXTENDED written 1: %0d reads, %0d writes on %0d words", reads, writes,
             DEPTH[0]);
    if (reads != (EXTENDED_EN ? 14 : 10) * DEPTH[0] || writes != 4 * DEPTH[0])
      fail($sformatf(
           "%0d reads and %0d writes, %0d and %0d expected",
           reads,
           writes,
           (EXTENDED_EN ? 14 : 10) * DEPTH[0],
           4 * DEPTH[0]
           ));
    rd(greg(REG_ARRAY_STATUS), data);
    if (data[15:8] !== mask) fail($sformatf("fail mask %02h, %02h expected", data[15:8], mask));
    if (!EXTENDED_EN && (data[15:8] & 8'h55) != 0)
      fail("extended compare bits set in a base build");
    host.check(dreg(0, REG_FAIL_COUNT), 32'h1, '1, "FAIL_COUNT");
    if (irq !== 8'h1) fail($sformatf("irq_o %02h", irq));
    host.check(greg(REG_LOG_STATUS), FAIL_LOG_EN ? 32'h1 : 32'h0, '1, "LOG_STATUS after a fail");
    if (!FAIL_LOG_EN) begin
      host.check(greg(REG_LOG_ENTRY0), 32'h0, '1, "LOG_ENTRY0 after a fail");
      host.check(greg(REG_LOG_ENTRY1), 32'h0, '1, "LOG_ENTRY1 after a fail");
    end
    obm_tb_pkg::rams[0].clear_faults();
  end

  // Saturated mission reads with a run waiting: no forced slot unless built
  wr(greg(REG_SLOT_CFG), 32'h0000_0101);
  wr(greg(REG_ARRAY_EN), 32'h2);
  wr(dreg(1, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(1, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  traffic[1] = make_traffic(TRAFFIC_SATURATED, 1000);
  cycles(20);
  wr(greg(REG_ARRAY_DUE), 32'h2);
  cycles(3000);
  traffic[1] = TRAFFIC_NONE;
  $display("saturated port with FORCE_EN written 1: %0d ready-low cycles in %0d requests",
           agent_stalls[1], agent_busy[1]);
  if (!FORCED_SLOT_EN && agent_stalls[1] != 0)
    fail($sformatf("%0d ready-low cycles without forced slots", agent_stalls[1]));
  quiesce();
endtask
