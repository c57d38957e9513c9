// Repair gate-level test steps, included in the testbench top

localparam bit [31:0] CMD_CHAIN_LOAD = 32'h1;
localparam bit [31:0] CMD_PROGRAM = 32'h2;

typedef struct {
  bit [1:0]       kind;
  int unsigned    mem;
  int unsigned    addr;
  bit [MAX_W-1:0] mask;
} stream_record_t;

// Words each memory is tested at, and the records of its last test
int unsigned test_words[NUM_MEMS][$];
stream_record_t pending[NUM_MEMS][$];
int unsigned mem_fails[NUM_MEMS];
int unsigned reads_checked = 0;

function automatic stream_record_t make_record(bit [1:0] kind, int unsigned mem,
                                               int unsigned addr = 0, bit [MAX_W-1:0] mask = '0);
  stream_record_t record;
  record.kind = kind;
  record.mem  = mem;
  record.addr = addr;
  record.mask = mask;
  return record;
endfunction

// Wait whole cycles, ending just after a falling edge
task automatic wait_cycles(int unsigned count);
  repeat (count) @(negedge clk);
  host.align();
endtask

// Drain the analyzer pipeline
task automatic settle();
  wait_cycles(8);
endtask

// Load one fuse word into the macro and the model
function automatic void preload_fuse(int unsigned word, bit [31:0] value);
  u_fuse.preload(word, value);
  ref_model.fuse[word] = value;
endfunction

function automatic bit [31:0] record_word(bit [1:0] kind, int unsigned mem, int unsigned index,
                                          int unsigned addr);
  obr_record_t record;
  record.kind  = kind;
  record.mem   = OBR_MEM_W'(mem);
  record.index = 1'(index);
  record.addr  = OBR_ADDR_W'(addr);
  return encode(record);
endfunction

// Fuse image with every kind of word the loader meets
task automatic load_fuse_image();
  int unsigned kinds[string];
  preload_fuse(0, record_word(OBR_KIND_ROW, 25, 0, 699));
  preload_fuse(2, record_word(OBR_KIND_ROW, 64, 0, 5) & 32'h3FFF_FFFF);
  preload_fuse(3, record_word(OBR_KIND_IO, 31, 0, 5) ^ 32'h0000_4000);
  preload_fuse(4, record_word(OBR_KIND_ROW, 3, 0, 7));
  preload_fuse(5, record_word(OBR_KIND_ROW, 40, 1, 1000));
  preload_fuse(6, record_word(OBR_KIND_ROW, 64, 1, 9) ^ 32'h0000_3000);
  preload_fuse(7, record_word(OBR_KIND_ROW, 25, 0, 700));
  preload_fuse(10, record_word(OBR_KIND_IO, 100, 1, 3));

  // Count the kinds of word, so that the image is known to hold each
  for (int unsigned w = 0; w < FUSE_WORDS; w++) begin
    word_read_t word = decode(ref_model.fuse[w]);
    string kind;
    case (word.kind)
      WORD_BLANK: kind = "blank";
      WORD_UNCOMMITTED: kind = "uncommitted";
      WORD_UNCORRECTABLE: kind = "uncorrectable";
      default:
      kind = !ref_model.record_valid(word.record) ? "invalid" :
          word.corrected ? "corrected" : "clean";
    endcase
    if (!kinds.exists(kind)) kinds[kind] = 0;
    kinds[kind]++;
  end
  foreach (kinds[kind]) progress($sformatf("fuse image: %0d %s words", kinds[kind], kind));
  check(kinds.num() == 6, "the fuse image lacks a kind of word");
endtask

// Plant a stuck cell in an SRAM model and test the memory at its word
function automatic void add_word(int unsigned mem, int unsigned word);
  foreach (test_words[mem][i]) if (test_words[mem][i] == word) return;
  test_words[mem].push_back(word);
endfunction

function automatic void stuck(int unsigned mem, obm_repair_e2e_pkg::region_e region,
                              int unsigned index, int unsigned word, int unsigned bitpos,
                              bit value);
  obm_repair_e2e_pkg::pred.add_stuck(mem, region, index, word, bitpos, value);
  if (region != obm_repair_e2e_pkg::REGION_ROW) add_word(mem, word);
endfunction

function automatic void stuck_column(int unsigned mem, int unsigned words[$], int unsigned bitpos,
                                     bit value);
  foreach (words[i]) stuck(mem, obm_repair_e2e_pkg::REGION_MAIN, 0, words[i], bitpos, value);
endfunction

// Faults of the flow, and the words every tested memory is read at
function automatic void plant_faults(int unsigned mems[$]);
  obm_repair_e2e_pkg::pred.clear_stuck();

  // Single cell, no spare at all, row with a faulty spare row
  stuck(0, obm_repair_e2e_pkg::REGION_MAIN, 0, 63, 0, 1'b0);
  stuck(3, obm_repair_e2e_pkg::REGION_MAIN, 0, 150, 31, 1'b1);
  stuck(5, obm_repair_e2e_pkg::REGION_MAIN, 0, 100, 10, 1'b1);
  stuck(5, obm_repair_e2e_pkg::REGION_ROW, 0, 0, 20, 1'b0);

  // Columns, one with a faulty spare IO
  stuck_column(9, '{100, 900, 1800}, 7, 1'b1);
  stuck_column(12, '{10, 2000, 5999}, 30, 1'b1);
  for (int unsigned b = 1; b <= 3; b++) begin
    stuck(12, obm_repair_e2e_pkg::REGION_MAIN, 0, 4000, b, 1'b0);
  end
  stuck_column(16, '{5, 20, 40}, 140, 1'b0);
  stuck(16, obm_repair_e2e_pkg::REGION_IO, 0, 20, 0, 1'b1);

  // Under the spares of the fuse image, and beside them
  stuck(25, obm_repair_e2e_pkg::REGION_MAIN, 0, 700, 77, 1'b1);
  stuck(25, obm_repair_e2e_pkg::REGION_MAIN, 0, 1500, 3, 1'b0);
  stuck(25, obm_repair_e2e_pkg::REGION_MAIN, 0, 1500, 4, 1'b0);
  stuck_column(31, '{0, 8000, 16383}, 5, 1'b1);
  stuck(40, obm_repair_e2e_pkg::REGION_MAIN, 0, 3, 0, 1'b1);

  // Last row of the largest memory
  stuck(127, obm_repair_e2e_pkg::REGION_MAIN, 0, 16383, 0, 1'b1);
  stuck(127, obm_repair_e2e_pkg::REGION_MAIN, 0, 16383, 143, 1'b1);

  // Add the first and last word and two random words of every tested memory
  foreach (mems[i]) begin
    int unsigned depth = GEOM[mems[i]].depth;
    add_word(mems[i], 0);
    add_word(mems[i], depth - 1);
    repeat (2) add_word(mems[i], $urandom_range(depth - 1, 0));
    test_words[mems[i]].sort();
  end
endfunction

// Failing bits of a word as the model's segment images and the stuck cells give them. A spare
// row takes every cell of its row, spare IO cells included, and of two spares naming the same
// row or IO the higher index wins.
function automatic bit [MAX_W-1:0] expected_fails(int unsigned mem, int unsigned word,
                                                  bit [MAX_W-1:0] pattern);
  obr_geom_t geom = GEOM[mem];
  obr_row_t active = ref_model.seg_active[mem];
  bit loaded = ref_model.seg_loaded[mem];
  int unsigned row = word >> obr_log2(geom.row_mux);
  int unsigned local_word = word % geom.row_mux;
  int row_spare = -1;
  bit [MAX_W-1:0] fails = '0;
  for (int unsigned i = 0; i < geom.spare_rows; i++) begin
    if (loaded && active.row[i].en && int'(active.row[i].addr) == int'(row)) row_spare = i;
  end
  for (int unsigned b = 0; b < geom.width; b++) begin
    int io_spare = -1;
    for (int unsigned i = 0; i < geom.spare_ios; i++) begin
      if (loaded && row_spare < 0 && active.io[i].en && int'(active.io[i].addr) == int'(b))
        io_spare = i;
    end
    foreach (obm_repair_e2e_pkg::pred.stuck_list[s]) begin
      obm_repair_e2e_pkg::stuck_t fault = obm_repair_e2e_pkg::pred.stuck_list[s];
      bit hit;
      if (fault.mem != mem) continue;
      if (row_spare >= 0)
        hit = fault.region == obm_repair_e2e_pkg::REGION_ROW && fault.index == row_spare &&
            fault.word == local_word && fault.bitpos == b;
      else if (io_spare >= 0)
        hit = fault.region == obm_repair_e2e_pkg::REGION_IO && fault.index == io_spare &&
            fault.word == word;
      else
        hit = fault.region == obm_repair_e2e_pkg::REGION_MAIN && fault.word == word &&
            fault.bitpos == b;
      if (hit) fails[b] = fault.value != pattern[b];
    end
  end
  return fails;
endfunction

// One access at a memory port, called just after a falling edge
task automatic mem_write(int unsigned mem, int unsigned word, bit [MAX_W-1:0] data);
  mem_req[mem] = 1'b1;
  mem_we[mem] = 1'b1;
  mem_addr[mem] = OBR_ADDR_W'(word);
  mem_wdata[mem] = data;
  @(negedge clk);
  mem_req[mem] = 1'b0;
  mem_we[mem]  = 1'b0;
endtask

task automatic mem_read(int unsigned mem, int unsigned word, output bit [MAX_W-1:0] data);
  mem_req[mem]  = 1'b1;
  mem_we[mem]   = 1'b0;
  mem_addr[mem] = OBR_ADDR_W'(word);
  @(negedge clk);
  mem_req[mem] = 1'b0;
  data = mem_rdata[mem];
endtask

// Test one memory with 0s and 1s at its words, one FAIL record per failing read
task automatic test_memory(int unsigned mem);
  bit [MAX_W-1:0] ones = '0;
  for (int unsigned b = 0; b < GEOM[mem].width; b++) ones[b] = 1'b1;
  pending[mem].delete();
  mem_fails[mem] = 0;
  pending[mem].push_back(make_record(OBR_REC_BEGIN, mem));
  foreach (test_words[mem][i]) begin
    int unsigned word = test_words[mem][i];
    for (int p = 0; p < 2; p++) begin
      bit [MAX_W-1:0] pattern = p == 0 ? '0 : ones;
      bit [MAX_W-1:0] data;
      bit [MAX_W-1:0] failing;
      bit [MAX_W-1:0] expected;
      mem_write(mem, word, pattern);
      mem_read(mem, word, data);
      failing  = (data ^ pattern) & ones;
      expected = expected_fails(mem, word, pattern);
      reads_checked++;
      check(failing == expected, $sformatf(
            "memory %0d word %0d fails in bits %h, the repair in the model gives %h",
            mem,
            word,
            failing,
            expected
            ));
      if (failing != 0) begin
        pending[mem].push_back(make_record(OBR_REC_FAIL, mem, word, failing));
        mem_fails[mem]++;
      end
    end
  end
  pending[mem].push_back(make_record(OBR_REC_END, mem));
endtask

// Offer one record and wait until it is taken
task automatic offer(stream_record_t record);
  longint unsigned limit = cycle + 1000;
  fs_valid = 1'b1;
  fs_kind  = record.kind;
  fs_mem   = OBR_MEM_W'(record.mem);
  fs_addr  = OBR_ADDR_W'(record.addr);
  fs_mask  = record.mask;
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
  fs_mem   = OBR_MEM_W'($urandom);
  fs_addr  = OBR_ADDR_W'($urandom);
  fs_mask  = MAX_W'({$urandom, $urandom, $urandom, $urandom, $urandom});
  host.align();
  ref_model.stream(record.kind, record.mem, record.addr, record.mask);
endtask

// Send the records of two memories at a time, interleaved, so that both slots are open
task automatic send_pairs(int unsigned mems[$]);
  for (int i = 0; i < mems.size(); i += 2) begin
    int unsigned first = mems[i];
    int unsigned second = i + 1 < mems.size() ? mems[i+1] : first;
    while (pending[first].size() != 0 || (second != first && pending[second].size() != 0)) begin
      if (pending[first].size() != 0) offer(pending[first].pop_front());
      if (second != first && pending[second].size() != 0) offer(pending[second].pop_front());
    end
  end
endtask

// Register access against the model
task automatic reg_check(int unsigned addr, string what);
  bit expected_error;
  bit [31:0] expected = ref_model.reg_read(addr, expected_error);
  obm_apb_result_t result;
  host.expect_waits = addr >= REG_WINDOW && !expected_error ? -1 : 1;
  host.xfer(1'b0, 16'(addr), '0, 4'h0, 3'b001, result);
  host.expect_waits = 1;
  if (addr >= REG_WINDOW && !expected_error)
    check(result.waits >= 2 && result.waits <= 4, $sformatf(
          "window read 0x%04h took %0d wait states", addr, result.waits));
  check(result.slverr == expected_error, $sformatf(
        "%s: read 0x%04h PSLVERR %0d, %0d expected", what, addr, result.slverr, expected_error));
  check(result.rdata === expected, $sformatf(
        "%s: read 0x%04h is %08h, %08h expected", what, addr, result.rdata, expected));
endtask

task automatic reg_write(int unsigned addr, bit [31:0] data);
  bit expected_error = ref_model.reg_write(addr, data, 4'hF, 3'b001);
  obm_apb_result_t result;
  host.xfer(1'b1, 16'(addr), data, 4'hF, 3'b001, result);
  check(result.slverr == expected_error, $sformatf(
        "write 0x%04h PSLVERR %0d, %0d expected", addr, result.slverr, expected_error));
endtask

task automatic clear_status();
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_ERR_STATUS, '1);
endtask

// Poll STATUS until the loader is idle
task automatic wait_idle(string what, int unsigned limit = 200_000);
  logic [31:0] status;
  longint unsigned start = cycle;
  do begin
    wait_cycles(16);
    host.read(16'(REG_STATUS), status);
  end while (status[2:0] != 3'(OBR_LSTATE_IDLE) && cycle < start + limit);
  check(status[2:0] == 3'(OBR_LSTATE_IDLE), $sformatf(
        "%s: loader not idle after %0d cycles, STATUS %08h", what, limit, status));
  progress($sformatf("%s ended within %0d cycles", what, cycle - start));
endtask

// Poll STATUS until every slot has written its result
task automatic wait_slots();
  logic [31:0] status;
  int unsigned polls = 0;
  do begin
    host.read(16'(REG_STATUS), status);
    polls++;
  end while (status[12:8] != 0 && polls < 100);
  check(status[12:8] == 0, $sformatf("STATUS.SLOTS reads %0d after the stream", status[12:8]));
endtask

// Compare the table window with the model, only the enable of a disabled spare
task automatic check_table(string what);
  for (int unsigned k = 0; k < NUM_MEMS; k++) begin
    for (int unsigned index = 0; index < 5; index++) begin
      int unsigned addr = REG_WINDOW + 32 * k + 4 * index;
      bit [31:0] expected = ref_model.window_word(ref_model.rows[k], index);
      bit [31:0] mask = index == 0 || expected[31] ? 32'hE000_3FFF : 32'h8000_0000;
      obm_apb_result_t result;
      host.expect_waits = -1;
      host.xfer(1'b0, 16'(addr), '0, 4'h0, 3'b001, result);
      host.expect_waits = 1;
      check(!result.slverr, $sformatf("%s: window 0x%04h PSLVERR", what, addr));
      check(result.waits >= 2 && result.waits <= 4, $sformatf(
            "%s: window read 0x%04h took %0d wait states", what, addr, result.waits));
      check((result.rdata & mask) === (expected & mask), $sformatf(
            "%s: memory %0d word %0d reads %08h, %08h expected",
            what,
            k,
            index,
            result.rdata,
            expected
            ));
    end
  end
endtask

// Compare the segments' outputs with the model, only the enable of a disabled spare
function automatic void check_segments(string what);
  for (int unsigned k = 0; k < NUM_MEMS; k++) begin
    obr_row_t active = ref_model.seg_active[k];
    check(
        seg_loaded[k] === ref_model.seg_loaded[k], $sformatf(
        "%s: segment %0d loaded_o %b, %b expected", what, k, seg_loaded[k], ref_model.seg_loaded[k]
        ));
    for (int unsigned i = 0; i < 2; i++) begin
      logic [OBR_ADDR_W-1:0] row_addr = seg_row_addr[k][i*OBR_ADDR_W+:OBR_ADDR_W];
      logic [  OBR_IO_W-1:0] io_addr = seg_io_addr[k][i*OBR_IO_W+:OBR_IO_W];
      check(seg_row_en[k][i] === active.row[i].en, $sformatf(
            "%s: segment %0d row %0d enable %b, %b expected",
            what,
            k,
            i,
            seg_row_en[k][i],
            active.row[i].en
            ));
      if (active.row[i].en || i >= GEOM[k].spare_rows)
        check(row_addr === active.row[i].addr, $sformatf(
              "%s: segment %0d row %0d address %0d, %0d expected",
              what,
              k,
              i,
              row_addr,
              active.row[i].addr
              ));
      check(seg_io_en[k][i] === active.io[i].en, $sformatf(
            "%s: segment %0d IO %0d enable %b, %b expected",
            what,
            k,
            i,
            seg_io_en[k][i],
            active.io[i].en
            ));
      if (active.io[i].en || i >= GEOM[k].spare_ios)
        check(io_addr === active.io[i].addr[OBR_IO_W-1:0], $sformatf(
              "%s: segment %0d IO %0d number %0d, %0d expected",
              what,
              k,
              i,
              io_addr,
              active.io[i].addr[OBR_IO_W-1:0]
              ));
    end
  end
endfunction

// Compare the fuse array and the pulse count with the model
function automatic void check_fuse(string what);
  for (int unsigned w = 0; w < FUSE_WORDS; w++) begin
    check(u_fuse.peek(w) == ref_model.fuse[w], $sformatf(
          "%s: fuse word %0d is %08h, %08h expected", what, w, u_fuse.peek(w), ref_model.fuse[w]));
  end
  check(u_fuse.pulses == ref_model.pulses, $sformatf(
        "%s: %0d pulses given, %0d expected", what, u_fuse.pulses, ref_model.pulses));
endfunction

// Compare every register, the table, the segments, the fuse array and the pins with the model
task automatic check_all(string what);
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
      REG_CHAIN_LOADS,
      'h048,
      REG_WINDOW + 'h14
  };
  int unsigned errors_before = errors;
  settle();
  foreach (regs[i]) reg_check(regs[i], what);
  check_table(what);
  check_segments(what);
  check_fuse(what);
  check(repair_ready === ref_model.ready, $sformatf(
        "%s: repair_ready_o %b, %b expected", what, repair_ready, ref_model.ready));
  check(irq === ref_model.irq(), $sformatf("%s: irq_o %b, %b expected", what, irq, ref_model.irq()
        ));
  progress($sformatf(
           "%s: registers, table, segments and fuses checked, %0d mismatches",
           what,
           errors - errors_before
           ));
endtask

// Block reset and the boot that follows, the segments reset too on a cold boot
task automatic boot(bit cold, string what);
  longint unsigned released;
  longint unsigned limit;
  phase = what;
  progress($sformatf("%s: block reset%s", what, cold ? " and segment resets" : ""));
  @(negedge clk);
  rst_n = 1'b0;
  if (cold) seg_rst_n = 1'b0;
  repeat (4) @(negedge clk);
  seg_rst_n = 1'b1;
  @(negedge clk);
  rst_n = 1'b1;
  released = cycle;
  ref_model.block_reset();
  if (cold) for (int unsigned k = 0; k < NUM_MEMS; k++) ref_model.segment_reset(k);
  limit = cycle + 200_000;
  while (repair_ready !== 1'b1 && cycle < limit) @(negedge clk);
  host.align();
  boot_cycles = cycle - released;
  check(repair_ready === 1'b1, $sformatf("%s: repair_ready_o never rose", what));
  check(boot_cycles < BOOT_LIMIT, $sformatf(
        "%s: boot took %0d cycles, %0d allowed", what, boot_cycles, BOOT_LIMIT));
  progress($sformatf("%s: boot took %0d cycles", what, boot_cycles));
  ref_model.boot(1'b1);
  check_all(what);
endtask

// Test a set of memories, stream their records and check which of them failed
task automatic bist(string what, int unsigned mems[$], int unsigned failing[$]);
  string text = "";
  phase = what;
  progress($sformatf("%s: %0d memories tested at their words", what, mems.size()));
  foreach (mems[i]) test_memory(mems[i]);
  send_pairs(mems);
  settle();
  wait_slots();
  foreach (mems[i]) begin
    int unsigned mem = mems[i];
    bit listed = 1'b0;
    foreach (failing[j]) if (failing[j] == mem) listed = 1'b1;
    text = {text, $sformatf(" m%0d:%0d", mem, mem_fails[mem])};
    check((mem_fails[mem] != 0) == listed, $sformatf(
          "%s: memory %0d shows %0d failing reads, %s expected",
          what,
          mem,
          mem_fails[mem],
          listed ? "some" : "none"
          ));
  end
  progress($sformatf("%s: failing reads per memory%s", what, text));
  check_all(what);
endtask

// Write CMD after the stream has drained
task automatic command(bit [31:0] value, string what);
  int err;
  settle();
  host.write(16'(REG_CMD), value);
  err = ref_model.command(value, 1'b0, pgm_allow);
  check(err < 0, $sformatf("%s: command refused in the model, error bit %0d", what, err));
endtask

task automatic chain_load(string what);
  phase = what;
  command(CMD_CHAIN_LOAD, what);
  wait_idle(what);
  ref_model.chain_load(1'b1);
  check_all(what);
endtask

task automatic program_fuses(string what);
  phase = what;
  reg_write(REG_UNLOCK, OBR_UNLOCK_KEY);
  command(CMD_PROGRAM, what);
  wait_idle(what, 400_000);
  ref_model.program_spares();
  progress(
      $sformatf(
      "%s: %0d records committed, %0d pulses", what, ref_model.counters[CNT_RECORDS], u_fuse.pulses
      ));
  check_all(what);
endtask

// Boot from the image, analysis, two loads with retests, programming and a cold boot
task automatic run_flow();
  int unsigned mems[$] = '{0, 3, 5, 9, 12, 16, 25, 31, 40, 64, 100, 127};
  phase = "setup";
  load_fuse_image();
  plant_faults(mems);
  boot(1'b1, "cold boot from the fuse image");
  reg_write(REG_IRQ_ENABLE, 32'h2);
  clear_status();

  bist("analysis", mems, '{0, 3, 5, 9, 12, 16, 25, 40, 127});
  chain_load("first chain load");
  bist("first retest", mems, '{3, 5, 16});
  chain_load("second chain load");
  bist("second retest", mems, '{3});

  program_fuses("program");
  boot(1'b1, "cold boot from the programmed fuses");
  bist("retest after the cold boot", mems, '{3});
endtask

function automatic void finish_test();
  int unsigned total = errors + host.errors + u_fuse.errors + pin_errors;
  phase = "end";
  $display("memory reads checked against the model: %0d", reads_checked);
  $display("checks %0d, pin checks %0d cycles, APB transfers %0d", checks, pin_checks,
           host.transfers);
  $display("errors %0d (testbench %0d, APB %0d, fuse timing %0d, pins %0d), cycles %0d", total,
           errors, host.errors, u_fuse.errors, pin_errors, cycle);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", total);
  $finish;
endfunction
