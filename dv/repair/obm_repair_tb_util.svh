// Repair testbench helpers

// Wait whole cycles, ending just after a falling edge
task automatic wait_cycles(int unsigned count);
  /* verilator no_inline_task */
  repeat (count) @(negedge clk);
  host.align();
endtask

// Copy the fuse timing registers into the fuse model, a zero field acts as 1
function automatic void sync_fuse_timing();
  bit [31:0] time0 = ref_model.fuse_time0;
  bit [31:0] time1 = ref_model.fuse_time1;
  u_fuse.t_read  = time0[7:0] == 0 ? 1 : time0[7:0];
  u_fuse.t_setup = time0[15:8] == 0 ? 1 : time0[15:8];
  u_fuse.t_hold  = time0[23:16] == 0 ? 1 : time0[23:16];
  u_fuse.t_gap   = time0[31:24] == 0 ? 1 : time0[31:24];
  u_fuse.t_pulse = time1[15:0] == 0 ? 1 : time1[15:0];
endfunction

// Load a fuse image into the macro and the model
function automatic void preload_fuse(int unsigned word, bit [31:0] value);
  u_fuse.preload(word, value);
  ref_model.fuse[word] = value;
endfunction

function automatic void blank_fuse();
  u_fuse.blank_all();
  u_fuse.clear_faults();
  foreach (ref_model.fuse[w]) begin
    ref_model.fuse[w] = '0;
    ref_model.dead[w] = '0;
    ref_model.late[w] = '0;
  end
  ref_model.late_pulses.delete();
endfunction

function automatic void dead_bit(int unsigned word, int unsigned bitpos);
  u_fuse.set_dead_bit(word, bitpos);
  ref_model.dead[word][bitpos] = 1'b1;
endfunction

function automatic void late_bit(int unsigned word, int unsigned bitpos);
  u_fuse.set_late_bit(word, bitpos);
  ref_model.late[word][bitpos] = 1'b1;
  ref_model.late_pulses[word*32+bitpos] = 0;
endfunction

// A cell stuck at 1, which reads 1 without a pulse
function automatic void stuck_bit(int unsigned word, int unsigned bitpos);
  u_fuse.set_stuck_bit(word, bitpos);
  ref_model.fuse[word][bitpos] = 1'b1;
endfunction

// Take the fuse cells as the macro left them, after an aborted pulse
function automatic void take_fuse_cells();
  foreach (ref_model.fuse[w]) ref_model.fuse[w] = u_fuse.peek(w);
endfunction

// Wait for repair_ready_o and return the cycles since the block reset was released
task automatic wait_boot(longint unsigned released);
  /* verilator no_inline_task */
  longint unsigned limit = cycle + 200000;
  while (!repair_ready && cycle < limit) @(negedge clk);
  host.align();
  if (!repair_ready) error("repair_ready_o never rose");
  boot_cycles = cycle - released;
endtask

// Block reset, with the segments' resets as chosen, and the boot that follows
task automatic block_reset(bit reset_segments, bit chain_ok = 1'b1, int unsigned cycles = 3,
                           bit after_abort = 1'b0);
  /* verilator no_inline_task */
  longint unsigned released;
  @(negedge clk);
  rst_n = 1'b0;
  if (reset_segments) seg_rst_n = '0;
  repeat (cycles) @(negedge clk);
  seg_rst_n = '1;
  @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  host.align();
  ref_model.block_reset();
  if (reset_segments) begin
    for (int unsigned k = 0; k < NUM_MEMS; k++) ref_model.segment_reset(k);
  end
  sync_fuse_timing();

  // Take the cells of an aborted pulse, blown or not by the macro's coin
  if (after_abort) begin
    take_fuse_cells();
    ref_model.pulses = u_fuse.pulses;
  end
  wait_boot(released);
  ref_model.boot(chain_ok);
  progress($sformatf("boot took %0d cycles", boot_cycles));
endtask

// Offer one record and wait until it is taken
task automatic offer(bit [1:0] kind, int unsigned mem, int unsigned addr,
                     bit [OBR_MAX_WIDTH-1:0] mask, bit to_model = 1'b1);
  /* verilator no_inline_task */
  longint unsigned limit = cycle + 100000;
  fs_valid = 1'b1;
  fs_kind  = kind;
  fs_mem   = 7'(mem);
  fs_addr  = 14'(addr);
  fs_mask  = MAX_W'(mask);
  forever begin
    #(HALF - 1);
    if (fs_ready === 1'b1) break;
    @(negedge clk);
    if (cycle > limit) begin
      error("fs_ready_o stays low");
      break;
    end
  end
  @(negedge clk);
  fs_valid = 1'b0;
  fs_kind  = 2'($urandom);
  fs_mem   = 7'($urandom);
  fs_addr  = 14'($urandom);
  fs_mask  = MAX_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
  host.align();
  if (to_model) ref_model.stream(kind, mem, addr, mask);
endtask

// Wait for a number of shift strobes, which can be high in back-to-back cycles at CHAIN_DIV 1
task automatic wait_shifts(int unsigned count);
  /* verilator no_inline_task */
  int unsigned seen = 0;
  while (seen < count) begin
    @(negedge clk);
    if (chain_shift) seen++;
  end
  host.align();
endtask

// Drain the analyzer pipeline
task automatic settle();
  /* verilator no_inline_task */
  wait_cycles(8);
endtask

// Register access against the model
task automatic reg_check(int unsigned addr, string what = "");
  /* verilator no_inline_task */
  bit expected_error;
  bit [31:0] expected = ref_model.reg_read(addr, expected_error);
  obm_apb_result_t result;
  host.expect_waits = addr >= REG_WINDOW && !expected_error ? -1 : 1;
  host.xfer(1'b0, 16'(addr), '0, 4'h0, 3'b001, result);
  host.expect_waits = 1;
  if (addr >= REG_WINDOW && !expected_error && (result.waits < 2 || result.waits > 4))
    error($sformatf("window read 0x%04h took %0d wait states", addr, result.waits));
  if (result.slverr != expected_error)
    error($sformatf(
          "%s read 0x%04h PSLVERR %0d, %0d expected", what, addr, result.slverr, expected_error));
  if (result.rdata !== expected)
    error($sformatf("%s read 0x%04h is %08h, %08h expected", what, addr, result.rdata, expected));
endtask

task automatic reg_write(int unsigned addr, bit [31:0] data, bit [3:0] strobe = 4'hF,
                         bit [2:0] prot = 3'b001);
  /* verilator no_inline_task */
  bit expected_error = ref_model.reg_write(addr, data, strobe, prot);
  obm_apb_result_t result;
  host.xfer(1'b1, 16'(addr), data, strobe, prot, result);
  if (result.slverr != expected_error)
    error($sformatf("write 0x%04h PSLVERR %0d, %0d expected", addr, result.slverr, expected_error));
  if (addr == REG_FUSE_TIME0 || addr == REG_FUSE_TIME1) sync_fuse_timing();
endtask

// Write CMD and judge it in the model, return the error bit or -1
task automatic command(bit [31:0] value, bit busy = 1'b0, bit record_taken = 1'b0, output int err);
  /* verilator no_inline_task */
  if (!record_taken) settle();
  host.write(16'(REG_CMD), value);
  err = ref_model.command(value, busy, pgm_allow, record_taken);
endtask

task automatic unlock();
  /* verilator no_inline_task */
  reg_write(REG_UNLOCK, OBR_UNLOCK_KEY);
endtask

// Poll STATUS until the loader is idle
task automatic wait_idle(int unsigned limit = 400000);
  /* verilator no_inline_task */
  logic [31:0] status;
  longint unsigned end_cycle = cycle + limit;
  do begin
    wait_cycles(16);
    host.read(16'(REG_STATUS), status);
  end while (status[2:0] != 3'd1 && cycle < end_cycle);
  if (status[2:0] != 3'd1) error($sformatf("loader not idle, STATUS %08h", status));
endtask

// Run a chain load to the end
task automatic chain_load(bit chain_ok = 1'b1);
  /* verilator no_inline_task */
  int err;
  command(32'h1, 1'b0, 1'b0, err);
  if (err >= 0) begin
    error($sformatf("CHAIN_LOAD refused in the model, error bit %0d", err));
    return;
  end
  wait_idle();
  ref_model.chain_load(chain_ok);
endtask

// Run a PROGRAM command to the end, pgm_allow_i falls after the given number of pulses
task automatic program_fuses(int unsigned allow_pulses = '1, bit with_unlock = 1'b1);
  /* verilator no_inline_task */
  int err;
  int unsigned start = ref_model.pulses;
  if (with_unlock) unlock();
  command(32'h2, 1'b0, 1'b0, err);
  if (err >= 0) return;
  if (allow_pulses != '1) deny_at = start + allow_pulses;
  wait_idle();
  deny_at = '1;
  if (deny_hit) pgm_allow = 1'b0;
  // Clear with a nonblocking write like the negedge process that sets it, since Verilator
  // refuses the mix of both kinds once this task is out of line
  deny_hit <= 1'b0;
  ref_model.program_spares(allow_pulses == '1 ? '1 : start + allow_pulses);
endtask

// Compare the table window with the model, only the enable of a disabled spare
// Read a table-window word, which takes 2 to 4 wait states and never errors
task automatic read_window(int unsigned addr, string what, output logic [31:0] data);
  /* verilator no_inline_task */
  obm_apb_result_t result;
  host.expect_waits = -1;
  host.xfer(1'b0, 16'(addr), '0, 4'h0, 3'b001, result);
  host.expect_waits = 1;
  data = result.rdata;
  if (result.slverr) error($sformatf("%s: window 0x%04h PSLVERR", what, addr));
  if (result.waits < 2 || result.waits > 4)
    error($sformatf("%s: window read 0x%04h took %0d wait states", what, addr, result.waits));
endtask

task automatic check_table(string what);
  /* verilator no_inline_task */
  for (int unsigned k = 0; k < NUM_MEMS; k++) begin
    for (int unsigned index = 0; index < 5; index++) begin
      int unsigned addr = REG_WINDOW + 32 * k + 4 * index;
      bit [31:0] expected = ref_model.window_word(ref_model.rows[k], index);
      bit [31:0] mask = index == 0 || expected[31] ? 32'hE000_3FFF : 32'h8000_0000;
      logic [31:0] data;
      read_window(addr, what, data);
      if ((data & mask) !== (expected & mask))
        error($sformatf(
              "%s: memory %0d word %0d reads %08h, %08h expected", what, k, index, data, expected));
    end
  end
endtask

// Compare the segments' outputs with the model, only the enable of a disabled spare
function automatic void check_segments(string what);
  for (int unsigned k = 0; k < NUM_MEMS; k++) begin
    obr_row_t active = ref_model.seg_active[k];
    if (seg_loaded[k] !== ref_model.seg_loaded[k])
      error($sformatf(
            "%s: segment %0d loaded_o %b, %b expected",
            what,
            k,
            seg_loaded[k],
            ref_model.seg_loaded[k]
            ));
    for (int unsigned i = 0; i < 2; i++) begin
      logic [13:0] row_addr = seg_row_addr[k][i*14+:14];
      logic [ 7:0] io_addr = seg_io_addr[k][i*8+:8];
      if (seg_row_en[k][i] !== active.row[i].en)
        error($sformatf(
              "%s: segment %0d row %0d enable %b, %b expected",
              what,
              k,
              i,
              seg_row_en[k][i],
              active.row[i].en
              ));
      if ((active.row[i].en || i >= GEOM[k].spare_rows) && row_addr !== active.row[i].addr)
        error($sformatf(
              "%s: segment %0d row %0d address %0d, %0d expected",
              what,
              k,
              i,
              row_addr,
              active.row[i].addr
              ));
      if (seg_io_en[k][i] !== active.io[i].en)
        error($sformatf(
              "%s: segment %0d IO %0d enable %b, %b expected",
              what,
              k,
              i,
              seg_io_en[k][i],
              active.io[i].en
              ));
      if ((active.io[i].en || i >= GEOM[k].spare_ios) && io_addr !== active.io[i].addr[7:0])
        error($sformatf(
              "%s: segment %0d IO %0d number %0d, %0d expected",
              what,
              k,
              i,
              io_addr,
              active.io[i].addr[7:0]
              ));
    end
  end
endfunction

// Compare the fuse array with the model
function automatic void check_fuse(string what);
  for (int unsigned w = 0; w < FUSE_WORDS; w++) begin
    if (u_fuse.peek(w) != ref_model.fuse[w])
      error($sformatf(
            "%s: fuse word %0d is %08h, %08h expected", what, w, u_fuse.peek(w), ref_model.fuse[w]
            ));
  end
  if (u_fuse.pulses != ref_model.pulses)
    error($sformatf("%s: %0d pulses given, %0d expected", what, u_fuse.pulses, ref_model.pulses));
endfunction

// Compare every register, the table, the segments, the fuse array and the pins
task automatic check_all(string what);
  /* verilator no_inline_task */
  int unsigned regs[$] = '{
      REG_ID,
      REG_CAPS,
      REG_FUSE_CAPS,
      REG_CHAIN_LEN,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_ERR_STATUS,
      REG_FUSE_TIME0,
      REG_FUSE_TIME1,
      REG_ANALYSES,
      REG_UNREPAIRABLE,
      REG_STREAM_ERRORS,
      REG_RECORDS,
      REG_VERIFY_FAILS,
      REG_CHAIN_LOADS
  };
  int unsigned errors_at_start = errors;
  settle();
  foreach (regs[i]) reg_check(regs[i], what);
  check_table(what);
  check_segments(what);
  check_fuse(what);
  if (repair_ready !== ref_model.ready)
    error($sformatf("%s: repair_ready_o %b, %b expected", what, repair_ready, ref_model.ready));
  if (irq !== ref_model.irq())
    error($sformatf("%s: irq_o %b, %b expected", what, irq, ref_model.irq()));
  progress($sformatf("%s checked, %0d mismatches", what, errors - errors_at_start));
endtask

// Write CMD at once, without draining the analyzer first
task automatic command_now(bit [31:0] value, bit busy = 1'b0);
  /* verilator no_inline_task */
  host.write(16'(REG_CMD), value);
  void'(ref_model.command(value, busy, pgm_allow));
endtask

// Offer one record and return the cycles until it was taken, 1 without a stall
task automatic offer_timed(bit [1:0] kind, int unsigned mem, int unsigned addr,
                           bit [OBR_MAX_WIDTH-1:0] mask, output int unsigned cycles);
  /* verilator no_inline_task */
  longint unsigned start = cycle;
  offer(kind, mem, addr, mask);
  cycles = int'(cycle - start);
endtask

// Clear every interrupt and error bit in the block and the model
task automatic clear_status();
  /* verilator no_inline_task */
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_ERR_STATUS, '1);
endtask

// Set every flop's reset-free state at random and start from a cold boot
task automatic cold_boot();
  /* verilator no_inline_task */
  chain_fault = 0;
  pgm_allow   = 1'b1;
  block_reset(1'b1);
endtask

// Random mask of failing bits below a width
function automatic bit [OBR_MAX_WIDTH-1:0] random_mask(int unsigned width, int unsigned bits);
  bit [OBR_MAX_WIDTH-1:0] mask = '0;
  repeat (bits) mask[$urandom_range(width-1)] = 1'b1;
  return mask;
endfunction

// One analysis of a memory with the given failing cells
task automatic analyze(int unsigned mem, int unsigned fails, int unsigned bits = 1);
  /* verilator no_inline_task */
  offer(OBR_REC_BEGIN, mem, 0, '0);
  repeat (fails) begin
    offer(OBR_REC_FAIL, mem, $urandom_range(GEOM[mem].depth - 1), random_mask(GEOM[mem].width, bits
          ));
  end
  offer(OBR_REC_END, mem, 0, '0);
endtask

function automatic void finish_test();
  int unsigned total = errors + host.errors + u_fuse.errors + strobe_errors;
  $display("%s: chain_so_o was stable for at least %0d cycles at a shift strobe", test_name,
           so_setup_min);
  if (pass_gap_max != 0)
    $display("%s: shifts within a pass came %0d to %0d cycles apart, CHAIN_DIV %0d", test_name,
             pass_gap_min, pass_gap_max, DIV);
  if (late_window + late_short != 0)
    $display("%s: %0d late shifts across a window read, %0d next to a short segment", test_name,
             late_window, late_short);
  $display("%s: %0d checks failed (testbench %0d, APB %0d, fuse timing %0d, strobes %0d)",
           test_name, total, errors, host.errors, u_fuse.errors, strobe_errors);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %s, %0d errors", test_name, total);
  $finish;
endfunction
