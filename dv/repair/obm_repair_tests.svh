// Repair block top-level tests

// Cold boot with blank fuses
task automatic test_boot();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  check_all("cold boot, blank fuses");
  if (NUM_MEMS == 128) begin
    $display("%s: boot of %0d memories, chain of %0d bits, took %0d cycles, %0s the 56,000 of the specification",
             test_name, NUM_MEMS, CHAIN_LEN, boot_cycles, boot_cycles < 56000 ? "within" : "above");
    if (boot_cycles >= 56000) error($sformatf("boot took %0d cycles", boot_cycles));
  end
  for (int unsigned k = 0; k < NUM_MEMS; k++) begin
    if (ref_model.rows[k] != '0) error($sformatf("model row %0d is not empty", k));
  end

  // Boot again with the segments kept
  block_reset(1'b0);
  check_all("warm boot, blank fuses");
endtask

// Boot from a generated fuse image
task automatic test_image();
  /* verilator no_inline_task */
  string path;
  bit [31:0] image[FUSE_WORDS];
  if (!$value$plusargs("fuse_image=%s", path)) begin
    error("no +fuse_image given");
    return;
  end
  foreach (image[w]) image[w] = '0;
  $readmemh(path, image);
  blank_fuse();
  foreach (image[w]) preload_fuse(w, image[w]);
  progress($sformatf("fuse image %s loaded", path));

  // Count the kinds of word in the image
  begin
    int unsigned kinds[string];
    foreach (image[w]) begin
      word_read_t word = decode(image[w]);
      string kind;
      case (word.kind)
        WORD_BLANK: kind = "blank";
        WORD_UNCOMMITTED: kind = "uncommitted";
        WORD_UNCORRECTABLE: kind = "uncorrectable";
        default: begin
          kind = !ref_model.record_valid(word.record) ? "invalid" :
              word.corrected ? "corrected" : "clean";
        end
      endcase
      if (!kinds.exists(kind)) kinds[kind] = 0;
      kinds[kind]++;
    end
    foreach (kinds[kind]) progress($sformatf("%0d %s words", kinds[kind], kind));
    if (kinds.num() != 6) error("the image lacks a kind of word");
  end

  cold_boot();
  $display("%s: boot of %0d memories took %0d cycles, %0s the 56,000 of the specification",
           test_name, NUM_MEMS, boot_cycles, boot_cycles < 56000 ? "within" : "above");
  if (boot_cycles >= 56000) error($sformatf("boot took %0d cycles", boot_cycles));
  check_all("cold boot from the image");

  // Soft repairs on top, then a warm boot that keeps them
  for (int unsigned i = 0; i < 6; i++) analyze($urandom_range(NUM_MEMS - 1), $urandom_range(1, 3));
  chain_load();
  check_all("chain load over the image");
  block_reset(1'b0);
  check_all("warm boot over the image");
endtask

// Soft repair through the fail stream and a chain load
task automatic test_soft();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();

  // Single cells, rows, columns and an unrepairable memory
  analyze(0, 1);
  analyze(1, 3, 2);
  offer(OBR_REC_BEGIN, 2, 0, '0);
  for (int unsigned i = 0; i < 4; i++) offer(OBR_REC_FAIL, 2, i * 64, 144'(1) << (i * 7));
  offer(OBR_REC_FAIL, 2, 8, '0);
  offer(OBR_REC_END, 2, 0, '0);
  analyze(4, 2);
  analyze(3, 2, 1);
  check_all("analyses");

  // Interleaved memories and an empty analysis
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_BEGIN, 5, 0, '0);
  offer(OBR_REC_FAIL, 0, 17, 144'h3);
  offer(OBR_REC_END, 5, 0, '0);
  offer(OBR_REC_FAIL, 0, 700, 144'h1);
  offer(OBR_REC_END, 0, 0, '0);
  check_all("interleaved analyses");

  chain_load();
  check_all("chain load");

  // A second analysis over loaded spares and a back-to-back BEGIN after END
  analyze(0, 2);
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 3, 144'h1);
  offer(OBR_REC_END, 4, 0, '0);
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 90, 144'h8);
  offer(OBR_REC_END, 4, 0, '0);
  check_all("second analyses");
  chain_load();
  check_all("second chain load");

  // Random analyses
  for (int unsigned i = 0; i < 20; i++) begin
    analyze($urandom_range(NUM_MEMS - 1), $urandom_range(0, 4), $urandom_range(1, 2));
  end
  chain_load();
  check_all("random analyses and chain load");
endtask

// Program the loaded spares, then boot warm and cold
task automatic test_program();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  analyze(0, 2);
  analyze(1, 1);
  analyze(2, 3);
  analyze(4, 1);

  // Pending spares are not programmed
  program_fuses();
  check_all("program with pending spares");
  chain_load();
  program_fuses();
  check_all("program");

  // Program again, nothing left to program
  program_fuses();
  check_all("program with nothing new");

  block_reset(1'b0);
  check_all("warm boot after programming");
  block_reset(1'b1);
  check_all("cold boot after programming");

  // A soft repair on a fused memory and its own record
  analyze(3, 2);
  chain_load();
  program_fuses();
  block_reset(1'b1);
  check_all("cold boot after a second programming");
endtask

// A dead bit fails verify, a late bit passes on a retry
task automatic test_verify();
  /* verilator no_inline_task */
  obr_record_t record;
  bit [31:0] word;
  int unsigned first_bit;
  blank_fuse();
  cold_boot();
  analyze(1, 1);
  analyze(2, 1);
  chain_load();

  // Break the first set bit of the first record's word
  record = '0;
  record.mem = 7'd1;
  record.kind = ref_model.rows[1].row[0].en ? OBR_KIND_ROW : OBR_KIND_IO;
  record.index = 1'b0;
  record.addr = ref_model.rows[1].row[0].en ? ref_model.rows[1].row[0].addr :
      ref_model.rows[1].io[0].addr;
  word = encode(record);
  first_bit = 0;
  while (!word[first_bit]) first_bit++;
  dead_bit(0, first_bit);
  late_bit(1, first_bit);
  late_bit(1, 31);
  dead_bit(2, 30);
  program_fuses();
  check_all("program with dead and late bits");

  // A late bit beyond the retries
  reg_write(REG_FUSE_TIME1, 32'h0000_0020);
  analyze(4, 1);
  chain_load();
  late_bit(3, 30);
  late_bit(3, 31);
  program_fuses();
  check_all("program without retries");

  block_reset(1'b1);
  check_all("cold boot after verify failures");
endtask

// Blank word below the last record, reset in a program pulse
task automatic test_abort();
  /* verilator no_inline_task */
  obr_record_t record = '0;
  record.kind  = OBR_KIND_ROW;
  record.mem   = 7'd0;
  record.index = 1'b1;
  record.addr  = 14'd77;
  blank_fuse();
  preload_fuse(1, encode(record));
  record.kind  = OBR_KIND_IO;
  record.mem   = 7'd1;
  record.index = 1'b0;
  record.addr  = 14'd5;
  preload_fuse(4, encode(record));
  cold_boot();
  check_all("boot over blank words");

  // Reset in the middle of the fifth pulse
  analyze(2, 2);
  chain_load();
  unlock();
  begin
    int err;
    int unsigned start = u_fuse.pulses;
    command(32'h2, 1'b0, 1'b0, err);
    while (u_fuse.pulses < start + 4) @(negedge clk);
    while (!fuse_pgm) @(negedge clk);
    wait_cycles(20);
    progress("block reset in a program pulse");
  end
  block_reset(1'b0, 1'b1, 3, 1'b1);
  if (u_fuse.aborted == 0) error("the fuse macro saw no aborted pulse");
  if (ref_model.fuse_next != 6)
    error($sformatf("model FUSE_NEXT %0d, 6 expected", ref_model.fuse_next));
  check_all("boot after the aborted pulse");
  program_fuses();
  check_all("program after the aborted pulse");
  block_reset(1'b1);
  check_all("cold boot after the aborted pulse");
endtask

// Faulty chains at a cold boot and at a chain load
task automatic test_chain();
  /* verilator no_inline_task */
  string names[6] = '{
      "",
      "broken",
      "stuck-at-0",
      "stuck-at-1",
      "one bit longer",
      "one bit shorter"
  };
  obr_record_t record = '0;
  record.kind  = OBR_KIND_IO;
  record.mem   = 7'd0;
  record.index = 1'b1;
  record.addr  = 14'd9;
  blank_fuse();
  preload_fuse(0, encode(record));
  cold_boot();
  analyze(1, 1);
  chain_load();
  check_all("good chain");

  for (int unsigned fault = 1; fault <= 5; fault++) begin
    chain_fault = fault;
    break_at = $urandom_range(NUM_MEMS - 1);
    progress($sformatf("%s chain", names[fault]));
    block_reset(1'b1, 1'b0);
    check_all($sformatf("cold boot, %s chain", names[fault]));
    clear_settle_chain_load(1'b0);
    check_all($sformatf("chain load, %s chain", names[fault]));
    chain_fault = 0;
  end

  // Chain broken after the first pass of a chain load
  progress("chain broken in the second pass");
  analyze(2, 1);
  clear_status();
  begin
    int err;
    command(32'h1, 1'b0, 1'b0, err);
    wait_shifts(CHAIN_LEN + 12);
    chain_fault = 1;
    break_at = $urandom_range(NUM_MEMS - 1);
    wait_idle();
    ref_model.chain_load(1'b0, 1'b1);
    chain_fault = 0;
  end
  check_all("chain load, chain broken in the second pass");
  chain_load();
  check_all("chain load after the chain was mended");

  // Segments held in reset through the boot
  progress("segments held in reset");
  @(negedge clk);
  rst_n = 1'b0;
  seg_rst_n = '0;
  wait_cycles(3);
  rst_n = 1'b1;
  ref_model.block_reset();
  sync_fuse_timing();
  for (int unsigned k = 0; k < NUM_MEMS; k++) ref_model.segment_reset(k);
  wait_boot(cycle);
  ref_model.boot(1'b0);
  seg_rst_n = '1;
  check_all("boot with the segments in reset");
  chain_load();
  check_all("chain load after the segments left reset");
endtask

task automatic clear_settle_chain_load(bit chain_ok);
  /* verilator no_inline_task */
  clear_status();
  chain_load(chain_ok);
endtask

// Block resets with soft repairs in the memories
task automatic test_reset();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  analyze(0, 2);
  analyze(2, 2);
  chain_load();
  analyze(1, 1);
  analyze(4, 1);
  check_all("loaded and pending repairs");
  block_reset(1'b0);
  check_all("warm boot with soft repairs");

  // Block reset in the middle of a chain load
  analyze(3, 2);
  analyze(1, 2);
  begin
    int err;
    command(32'h1, 1'b0, 1'b0, err);
    wait_shifts(CHAIN_LEN + 20);
    wait_cycles(1);
    progress("block reset in mid-shift");
  end
  block_reset(1'b0);
  check_all("boot after a reset in mid-shift");

  // A segment reset loses that memory's repair only
  seg_rst_n[0] = 1'b0;
  wait_cycles(2);
  seg_rst_n[0] = 1'b1;
  ref_model.segment_reset(0);
  offer(OBR_REC_BEGIN, 1, 0, '0);
  offer(OBR_REC_END, 1, 0, '0);
  check_all("segment reset");
  chain_load();
  check_all("chain load after a segment reset");
endtask

// Full fuse array and a word that is no longer blank
task automatic test_full();
  /* verilator no_inline_task */
  blank_fuse();
  for (int unsigned w = 0; w < FUSE_WORDS - 1; w++) preload_fuse(w, 32'h0000_0100 << (w % 8));
  cold_boot();
  analyze(0, 2);
  analyze(1, 1);
  chain_load();
  program_fuses();
  check_all("program into a full array");
  block_reset(1'b0);
  check_all("boot with a full array");

  // Word at FUSE_NEXT written behind the block's back
  blank_fuse();
  block_reset(1'b1);
  analyze(4, 1);
  chain_load();
  preload_fuse(0, 32'h0000_0004);
  program_fuses();
  check_all("program over a word that is not blank");
endtask

// Lost unlocks and pgm_allow_i
task automatic test_lock();
  /* verilator no_inline_task */
  int err;
  blank_fuse();
  cold_boot();
  analyze(0, 1);
  analyze(1, 1);
  analyze(2, 1);
  chain_load();

  // No key, a wrong key after the key, a command between
  program_fuses('1, 1'b0);
  check_all("program without the key");
  unlock();
  reg_write(REG_UNLOCK, 32'hC0DE_F05F);
  program_fuses('1, 1'b0);
  check_all("program after a wrong key");
  unlock();
  reg_check(REG_STATUS, "unlocked");
  command(32'h0, 1'b0, 1'b0, err);
  program_fuses('1, 1'b0);
  check_all("program after a command between");
  unlock();
  command(32'h4, 1'b0, 1'b0, err);
  program_fuses('1, 1'b0);
  check_all("program after CLEAR between");

  // Disarm with a CMD write that has a strobe low, the PROGRAM after it is locked out
  progress("CMD with a strobe low after the key");
  clear_status();
  unlock();
  reg_write(REG_CMD, 32'h2, 4'h7);
  reg_check(REG_STATUS, "unlock after CMD with a strobe low");
  program_fuses('1, 1'b0);
  if (ref_model.err_status != 32'(1) << ERR_CMD_LOCKED)
    error($sformatf("model ERR_STATUS %08h, CMD_LOCKED alone expected", ref_model.err_status));
  check_all("program after CMD with a strobe low");

  // Keep the unlock through a CMD write that ends with PSLVERR
  progress("CMD with PSLVERR after the key");
  unlock();
  reg_write(REG_CMD, 32'h2, 4'hF, 3'b000);
  reg_check(REG_STATUS, "unlock after CMD with PSLVERR");
  if (!ref_model.unlocked) error("model lost the unlock to a CMD write with PSLVERR");
  reg_write(REG_UNLOCK, 32'h0);
  check_all("unlock kept through CMD with PSLVERR");

  // Key written with a strobe low leaves the unlock as it was
  unlock();
  reg_write(REG_UNLOCK, OBR_UNLOCK_KEY, 4'h7);
  reg_check(REG_STATUS, "unlock with partial strobes");

  // Supply not allowed
  pgm_allow = 1'b0;
  program_fuses();
  check_all("program with pgm_allow_i low");
  pgm_allow = 1'b1;

  // Supply withdrawn in mid-programming
  clear_status();
  program_fuses(20);
  check_all("pgm_allow_i falls in mid-programming");
  pgm_allow = 1'b1;
  program_fuses();
  check_all("program the rest");
  block_reset(1'b1);
  check_all("cold boot after the denied word");
endtask

// Every command error
task automatic test_commands();
  /* verilator no_inline_task */
  int err;
  blank_fuse();
  cold_boot();
  reg_write(REG_IRQ_ENABLE, 32'h3F);
  clear_status();

  command(32'h3, 1'b0, 1'b0, err);
  command(32'h6, 1'b0, 1'b0, err);
  check_all("CMD_MULTI");
  clear_status();

  // Busy
  command(32'h1, 1'b0, 1'b0, err);
  command(32'h1, 1'b1, 1'b0, err);
  unlock();
  command(32'h2, 1'b1, 1'b0, err);
  command(32'h4, 1'b1, 1'b0, err);
  wait_idle();
  ref_model.chain_load(1'b1);
  check_all("CMD_BUSY");
  clear_status();

  // Slot open, closing slots and CLEAR
  analyze(0, 1);
  offer(OBR_REC_BEGIN, 1, 0, '0);
  settle();
  command(32'h1, 1'b0, 1'b0, err);
  unlock();
  command(32'h2, 1'b0, 1'b0, err);
  check_all("CMD_SLOT_OPEN");
  command(32'h4, 1'b0, 1'b0, err);
  check_all("CLEAR");
  command(32'h4, 1'b0, 1'b0, err);
  check_all("CLEAR with no slot");
  clear_status();

  // A record taken in the cycle of the CMD write
  begin
    int err_same;
    fork
      command(32'h1, 1'b0, 1'b1, err_same);
      begin
        @(negedge clk);
        @(negedge clk);
        offer(OBR_REC_BEGIN, 2, 0, '0);
      end
    join
  end
  check_all("CHAIN_LOAD with a record taken in the same cycle");
  command(32'h4, 1'b0, 1'b0, err);

  // A record offered after CHAIN_LOAD waits for the update
  command(32'h1, 1'b0, 1'b0, err);
  offer(OBR_REC_BEGIN, 3, 0, '0, 1'b0);
  if (last_update_cycle == 0 || cycle < last_update_cycle)
    error("a record was taken before the chain load ended");
  ref_model.chain_load(1'b1);
  ref_model.stream(OBR_REC_BEGIN, 3, 0, '0);
  offer(OBR_REC_END, 3, 0, '0);
  check_all("record held off by a chain load");

  // Locked and denied
  command(32'h2, 1'b0, 1'b0, err);
  unlock();
  pgm_allow = 1'b0;
  command(32'h2, 1'b0, 1'b0, err);
  pgm_allow = 1'b1;
  check_all("CMD_LOCKED and CMD_DENIED");

  // Interrupt enables
  reg_write(REG_IRQ_ENABLE, 32'h01);
  check_all("DONE enabled only");
  reg_write(REG_IRQ_STATUS, 32'h01);
  check_all("DONE cleared");
  reg_write(REG_IRQ_ENABLE, 32'h20);
  check_all("COMMAND enabled only");
  reg_write(REG_ERR_STATUS, 32'h0000_0C00, 4'h1);
  check_all("ERR_STATUS with a strobe off");
  clear_status();
  check_all("all clear");
endtask

// Every stream error
task automatic test_stream();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  reg_write(REG_IRQ_ENABLE, 32'h10);
  clear_status();

  // Range errors
  offer(2'd3, 0, 0, '0);
  offer(OBR_REC_BEGIN, NUM_MEMS, 0, '0);
  offer(OBR_REC_BEGIN, 127, 0, '0);
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, GEOM[0].depth, 144'h1);
  offer(OBR_REC_FAIL, 1, 3, 144'h100);
  offer(OBR_REC_FAIL, 1, 3, 144'h1);
  check_all("STREAM_RANGE");
  clear_status();

  // Open, full and no slot
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, 40, 144'h2);
  offer(OBR_REC_BEGIN, 3, 0, '0);
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 2, 144'h1);
  offer(OBR_REC_END, 4, 0, '0);
  offer(OBR_REC_FAIL, 2, 1, 144'h1);
  offer(OBR_REC_END, 0, 0, '0);
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_END, 3, 0, '0);
  offer(OBR_REC_END, 4, 0, '0);
  offer(OBR_REC_END, 4, 0, '0);
  check_all("BEGIN_OPEN, BEGIN_FULL and NO_SLOT");

  // Range ahead of the slot rules
  offer(OBR_REC_FAIL, 4, GEOM[4].depth + 1, 144'h1);
  check_all("range before no slot");

  // Table-window reads alongside the stream
  begin
    bit done = 1'b0;
    fork
      begin
        for (int unsigned i = 0; i < 12; i++) analyze(i % 2 == 0 ? 0 : 4, 3);
        done = 1'b1;
      end
      while (!done) begin
        logic [31:0] data;
        read_window(REG_WINDOW + 32 * ($urandom_range(1) * 4) + 4 * $urandom_range(4),
                    "window read beside the stream", data);
      end
    join
  end
  check_all("window reads beside the stream");

  // Back-to-back FAIL records at one per cycle
  begin
    longint unsigned start;
    offer(OBR_REC_BEGIN, 2, 0, '0);
    start = cycle;
    for (int unsigned i = 0; i < 16; i++) offer(OBR_REC_FAIL, 2, 8 * i, 144'h1);
    if (cycle - start > 18) error($sformatf("16 FAIL records took %0d cycles", cycle - start));
    offer(OBR_REC_END, 2, 0, '0);
  end
  check_all("FAIL records at one per cycle");
endtask

// Reset behaviour of the ports, registers and counters
task automatic test_regs();
  /* verilator no_inline_task */
  obm_apb_result_t result;
  logic [31:0] data;
  blank_fuse();
  cold_boot();
  check_all("reset values");

  // Register fields and strobes
  reg_write(REG_FUSE_TIME0, 32'h0506_0708);
  reg_write(REG_FUSE_TIME0, 32'hFFFF_FFFF, 4'h5);
  reg_write(REG_FUSE_TIME1, 32'hFFFF_FFFF, 4'h2);
  reg_write(REG_IRQ_ENABLE, 32'hFFFF_FFFF, 4'h2);
  reg_write(REG_IRQ_ENABLE, 32'h0000_002A);
  reg_write(REG_ID, 32'h0);
  reg_write(REG_CAPS, 32'h0);
  reg_write(REG_STATUS, 32'hFFFF_FFFF);
  reg_write(REG_CHAIN_LEN, 32'h0);
  check_all("register writes");

  // Error cases
  reg_check('h048);
  reg_check('hFFC);
  reg_check('h001);
  reg_check('h012);
  reg_check(REG_WINDOW + 32 * NUM_MEMS);
  reg_check(REG_WINDOW + 'h14);
  reg_check(REG_WINDOW + 'h1C);
  reg_check(REG_WINDOW + 2);
  reg_write(REG_WINDOW, 32'h1);
  reg_write('h048, 32'h1);
  reg_write(REG_IRQ_ENABLE, 32'h3F, 4'hF, 3'b000);
  reg_write(REG_ANALYSES, 32'h0, 4'hF, 3'b010);
  reg_write(REG_CMD, 32'h1, 4'hF, 3'b000);
  check_all("PSLVERR cases");

  // Counters clear on any strobe
  analyze(0, 1);
  analyze(1, 1);
  offer(OBR_REC_END, 2, 0, '0);
  reg_write(REG_ANALYSES, 32'h0, 4'h0);
  reg_write(REG_STREAM_ERRORS, 32'h0, 4'h8);
  check_all("counter writes");
  reg_write(REG_ANALYSES, 32'hFFFF_FFFF, 4'h1);
  check_all("counter cleared");

  // A clear that meets an increment, swept over the cycle of the record. The write takes effect
  // at the end of its third cycle, so a record taken from offset 2 on must survive the clear.
  for (int offset = -6; offset < 5; offset++) begin
    logic [31:0] value;
    fork
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        host.write(16'(REG_STREAM_ERRORS), 32'h0);
      end
      begin
        wait_cycles(offset > 0 ? offset : 0);
        offer(OBR_REC_END, 3, 0, '0);
      end
    join
    settle();
    host.read(16'(REG_STREAM_ERRORS), value);
    progress($sformatf("clear and increment at offset %0d, STREAM_ERRORS reads %0d", offset, value
             ));
    if (offset >= 2 && value != 1)
      error($sformatf(
            "STREAM_ERRORS reads %0d after a clear at offset %0d, 1 expected", value, offset));
    ref_model.counters[CNT_STREAM_ERRORS] = value;
  end

  // W1C meeting a set keeps the bit
  for (int offset = -6; offset < 5; offset++) begin
    logic [31:0] value;
    fork
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        host.write(16'(REG_ERR_STATUS), 32'h4);
      end
      begin
        wait_cycles(offset > 0 ? offset : 0);
        offer(OBR_REC_END, 3, 0, '0);
      end
    join
    settle();
    host.read(16'(REG_ERR_STATUS), value);
    progress($sformatf("W1C and set at offset %0d, ERR_STATUS reads %08h", offset, value));
    if (offset >= 2 && !value[2]) error($sformatf("ERR_STATUS.NO_SLOT lost at offset %0d", offset));
    ref_model.err_status[ERR_NO_SLOT] = value[2];
  end
  check_all("clear meeting a set");

  // An APB read and a record offered across the release of a block reset
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(3);
  fork
    begin
      host.expect_waits = -1;
      host.xfer(1'b0, 16'(REG_ID), '0, 4'h0, 3'b001, result);
      host.expect_waits = 1;
      if (result.rdata !== OBR_ID || result.slverr)
        error($sformatf("read across the reset gives %08h, PSLVERR %0d", result.rdata, result.slverr
              ));
    end
    begin
      wait_cycles(2);
      rst_n = 1'b1;
      ref_model.block_reset();
      sync_fuse_timing();
    end
    offer(OBR_REC_BEGIN, 1, 0, '0, 1'b0);
  join
  wait_boot(cycle);
  ref_model.boot(1'b1);
  ref_model.stream(OBR_REC_BEGIN, 1, 0, '0);
  check_all("APB and stream across a block reset");
  offer(OBR_REC_END, 1, 0, '0);

  // First cycle after a segment reset
  seg_rst_n[2] = 1'b0;
  wait_cycles(2);
  seg_rst_n[2] = 1'b1;
  ref_model.segment_reset(2);
  offer(OBR_REC_BEGIN, 2, 0, '0);
  host.read(16'(REG_ID), data);
  offer(OBR_REC_END, 2, 0, '0);
  check_all("APB and stream after a segment reset");
endtask

// Analyzer corners: failing spares, pending spares, spares that are not free
task automatic test_corners();
  /* verilator no_inline_task */
  obr_record_t record = '0;
  int unsigned row_addr;
  blank_fuse();

  // Memory 0 has spare row 1 from a fuse record and spare row 0 disabled
  record.kind  = OBR_KIND_ROW;
  record.mem   = 7'd0;
  record.index = 1'b1;
  record.addr  = 14'd40;
  preload_fuse(0, encode(record));
  cold_boot();
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, 4 * 9, 144'h1);
  offer(OBR_REC_FAIL, 0, 4 * 40 + 1, 144'h2);
  offer(OBR_REC_END, 0, 0, '0);
  check_all("spare row below the highest enabled is not free");

  // A failing loaded spare row is replaced by the next one
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 2 * 11, 144'h1);
  offer(OBR_REC_END, 4, 0, '0);
  chain_load();
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 2 * 11 + 1, 144'h4);
  offer(OBR_REC_END, 4, 0, '0);
  check_all("failing loaded spare row");

  // A pending spare covers its row and IO
  offer(OBR_REC_BEGIN, 2, 0, '0);
  offer(OBR_REC_FAIL, 2, 8 * 100, 144'h1);
  offer(OBR_REC_FAIL, 2, 8 * 200, 144'h1 << 143);
  offer(OBR_REC_END, 2, 0, '0);
  offer(OBR_REC_BEGIN, 2, 0, '0);
  offer(OBR_REC_FAIL, 2, 8 * 100 + 3, 144'h1);
  offer(OBR_REC_FAIL, 2, 8 * 300, 144'h1 << 143);
  offer(OBR_REC_END, 2, 0, '0);
  check_all("pending spares cover");

  // Many bits in one word, more than the spares
  row_addr = $urandom_range(GEOM[2].depth - 1);
  analyze(1, 1, 3);
  offer(OBR_REC_BEGIN, 3, 0, '0);
  offer(OBR_REC_FAIL, 3, 5, 144'h0003);
  offer(OBR_REC_FAIL, 3, 7, 144'h1000);
  offer(OBR_REC_END, 3, 0, '0);
  offer(OBR_REC_BEGIN, 2, 0, '0);
  offer(OBR_REC_FAIL, 2, row_addr, 144'hF0);
  offer(OBR_REC_END, 2, 0, '0);
  check_all("wide masks");

  // Memory without spares
  offer(OBR_REC_BEGIN, 5, 0, '0);
  offer(OBR_REC_FAIL, 5, 1, 144'h1);
  offer(OBR_REC_END, 5, 0, '0);
  check_all("memory without spares");
  chain_load();
  check_all("chain load of the corners");
endtask

// Random analyses, chain loads, programming and boots
task automatic test_random();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  for (int unsigned round = 0; round < 8; round++) begin
    int unsigned choice = $urandom_range(9);
    for (int unsigned i = 0; i < 4; i++) begin
      int unsigned mem = $urandom_range(NUM_MEMS - 1);
      int unsigned fails = $urandom_range(4);
      offer(OBR_REC_BEGIN, mem, 0, '0);
      repeat (fails) begin
        int unsigned addr = $urandom_range(GEOM[mem].depth - 1);
        offer(OBR_REC_FAIL, mem, addr, random_mask(GEOM[mem].width, $urandom_range(1, 3)));
        if ($urandom_range(1)) offer(OBR_REC_FAIL, mem, addr ^ 1, '0);
      end
      offer(OBR_REC_END, mem, 0, '0);
    end
    chain_load();
    if (choice < 4) program_fuses();
    else if (choice < 6) block_reset(1'b0);
    else if (choice < 7) block_reset(1'b1);
    check_all($sformatf("round %0d", round));
  end
endtask

// Loader states, commands in every operation and the order of command errors
task automatic test_loader();
  /* verilator no_inline_task */
  int err;
  logic [31:0] status;
  longint unsigned released;
  blank_fuse();
  cold_boot();
  analyze(0, 1);
  analyze(2, 1);
  chain_load();
  clear_status();

  // Commands while a boot runs
  progress("commands during a boot");
  @(negedge clk);
  rst_n = 1'b0;
  wait_cycles(3);
  rst_n = 1'b1;
  released = cycle;
  ref_model.block_reset();
  sync_fuse_timing();
  host.read(16'(REG_STATUS), status);
  if (status[3:0] != 4'h0) error($sformatf("STATUS %08h in the boot, STATE BOOT and READY 0 expected", status));
  command_now(32'h1, 1'b1);
  unlock();
  command_now(32'h2, 1'b1);
  command_now(32'h3, 1'b1);
  command_now(32'h4, 1'b1);
  if (repair_ready) error("the boot ended before the commands were judged");
  wait_boot(released);
  ref_model.boot(1'b1);
  check_all("commands during a boot");
  clear_status();

  // Commands while a chain load runs
  analyze(1, 1);
  command(32'h1, 1'b0, 1'b0, err);
  host.read(16'(REG_STATUS), status);
  if (status[2:0] != 3'd2) error($sformatf("STATUS %08h in a chain load, STATE 2 expected", status));
  unlock();
  command_now(32'h2, 1'b1);
  command_now(32'h5, 1'b1);
  wait_idle();
  ref_model.chain_load(1'b1);
  check_all("commands during a chain load");
  clear_status();

  // Commands while a program runs
  unlock();
  command(32'h2, 1'b0, 1'b0, err);
  host.read(16'(REG_STATUS), status);
  if (status[2:0] != 3'd3) error($sformatf("STATUS %08h in a program, STATE 3 expected", status));
  command_now(32'h1, 1'b1);
  unlock();
  command_now(32'h2, 1'b1);
  command_now(32'h4, 1'b1);

  // A record offered in the program waits for its end
  offer(OBR_REC_BEGIN, 5, 0, '0, 1'b0);
  if (last_take_cycle <= last_fuse_cycle)
    error($sformatf("record taken at edge %0d, the program strobes ran to edge %0d", last_take_cycle,
                    last_fuse_cycle));
  wait_idle();
  ref_model.program_spares();
  ref_model.stream(OBR_REC_BEGIN, 5, 0, '0);
  offer(OBR_REC_END, 5, 0, '0);
  check_all("commands during a program");
  clear_status();

  // SLOT_OPEN ahead of LOCKED, LOCKED ahead of DENIED
  offer(OBR_REC_BEGIN, 4, 0, '0);
  command(32'h2, 1'b0, 1'b0, err);
  pgm_allow = 1'b0;
  command(32'h2, 1'b0, 1'b0, err);
  command(32'h4, 1'b0, 1'b0, err);
  command(32'h2, 1'b0, 1'b0, err);
  pgm_allow = 1'b1;
  check_all("order of command errors");
  clear_status();

  // CMD acts only with every strobe, CMD and UNLOCK read as 0
  reg_write(REG_CMD, 32'h1, 4'hE);
  reg_write(REG_CMD, 32'h1, 4'h1);
  reg_check(REG_CMD, "CMD");
  unlock();
  reg_check(REG_UNLOCK, "UNLOCK");
  check_all("CMD with a strobe low");
  reg_write(REG_UNLOCK, 32'h0);

  // CLEAR in the cycle an END is taken lets the END finish
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, 4 * 33, 144'h1);
  settle();
  fork
    host.write(16'(REG_CMD), 32'h4);
    begin
      @(negedge clk);
      @(negedge clk);
      offer(OBR_REC_END, 0, 0, '0, 1'b0);
    end
  join
  if (last_take_cycle != last_write_cycle)
    error($sformatf("END taken at edge %0d, CMD written at edge %0d", last_take_cycle, last_write_cycle));
  ref_model.stream(OBR_REC_END, 0, 0, '0);
  void'(ref_model.command(32'h4, 1'b0, pgm_allow));
  check_all("CLEAR in the cycle of an END");

  // CLEAR in the cycle a BEGIN is taken frees its slot too
  fork
    host.write(16'(REG_CMD), 32'h4);
    begin
      @(negedge clk);
      @(negedge clk);
      offer(OBR_REC_BEGIN, 1, 0, '0, 1'b0);
    end
  join
  if (last_take_cycle != last_write_cycle)
    error($sformatf("BEGIN taken at edge %0d, CMD written at edge %0d", last_take_cycle, last_write_cycle));
  ref_model.stream(OBR_REC_BEGIN, 1, 0, '0);
  void'(ref_model.command(32'h4, 1'b0, pgm_allow));
  check_all("CLEAR in the cycle of a BEGIN");

  // PROGRAM in the cycle a record is taken is refused and uses up the unlock
  unlock();
  fork
    command(32'h2, 1'b0, 1'b1, err);
    begin
      @(negedge clk);
      @(negedge clk);
      offer(OBR_REC_BEGIN, 3, 0, '0);
    end
  join
  if (last_take_cycle != last_write_cycle)
    error($sformatf("BEGIN taken at edge %0d, CMD written at edge %0d", last_take_cycle, last_write_cycle));
  check_all("PROGRAM with a record taken in the same cycle");
  command(32'h4, 1'b0, 1'b0, err);
  check_all("CLEAR after the refused PROGRAM");
endtask

// Stream stalls, slot corners and a W1C clear that meets a set
task automatic test_stalls();
  /* verilator no_inline_task */
  int unsigned cycles;
  blank_fuse();
  cold_boot();
  clear_status();

  // At most one stall cycle for a BEGIN or an END, FAIL records at one per cycle
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer_timed(OBR_REC_FAIL, 0, 4 * 3, 144'h1, cycles);
  if (cycles > 2) error($sformatf("FAIL after BEGIN took %0d cycles", cycles));
  offer_timed(OBR_REC_FAIL, 0, 4 * 5, 144'h2, cycles);
  if (cycles != 1) error($sformatf("FAIL after FAIL took %0d cycles", cycles));
  offer_timed(OBR_REC_END, 0, 0, '0, cycles);
  if (cycles != 1) error($sformatf("END after FAIL took %0d cycles", cycles));
  offer_timed(OBR_REC_BEGIN, 1, 0, '0, cycles);
  if (cycles > 2) error($sformatf("BEGIN of another memory after END took %0d cycles", cycles));

  // BEGIN right after END of the same memory waits at most 8 cycles and sees the result
  offer(OBR_REC_FAIL, 1, 7, 144'h1);
  offer(OBR_REC_END, 1, 0, '0);
  offer_timed(OBR_REC_BEGIN, 1, 0, '0, cycles);
  if (cycles > 10) error($sformatf("BEGIN after END of the same memory took %0d cycles", cycles));
  progress($sformatf("BEGIN after END of the same memory took %0d cycles", cycles));
  offer(OBR_REC_FAIL, 1, 9, 144'h1);
  offer(OBR_REC_END, 1, 0, '0);
  check_all("BEGIN after END of the same memory");

  // A BEGIN that finds every slot open waits for the closing one
  offer(OBR_REC_BEGIN, 2, 0, '0);
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_END, 2, 0, '0);
  offer_timed(OBR_REC_BEGIN, 3, 0, '0, cycles);
  if (cycles > 10) error($sformatf("BEGIN behind a closing slot took %0d cycles", cycles));
  progress($sformatf("BEGIN behind a closing slot took %0d cycles", cycles));
  offer(OBR_REC_END, 4, 0, '0);
  offer(OBR_REC_END, 3, 0, '0);
  check_all("BEGIN waits for a closing slot");
  clear_status();

  // Dropped records never stall the stream
  offer(OBR_REC_BEGIN, 3, 0, '0);
  settle();
  for (int unsigned i = 0; i < 5; i++) begin
    bit [1:0] kinds[5] = '{OBR_REC_FAIL, OBR_REC_FAIL, OBR_REC_BEGIN, OBR_REC_END, 2'd3};
    int unsigned mems[5] = '{5, 1, 100, 4, 2};
    for (int unsigned j = 0; j < 6; j++) begin
      offer_timed(kinds[i], mems[i], i == 0 ? 64 + j : j, 144'h1, cycles);
      if (cycles != 1)
        error($sformatf("dropped record of kind %0d for memory %0d took %0d cycles", kinds[i], mems[i], cycles));
    end
  end
  check_all("dropped records");
  clear_status();

  // BEGIN_OPEN ahead of BEGIN_FULL, the open slot kept as it was
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, 4 * 20, 144'h1);
  offer(OBR_REC_BEGIN, 0, 0, '0);
  offer(OBR_REC_FAIL, 0, 4 * 30, 144'h1);
  offer(OBR_REC_END, 0, 0, '0);
  offer(OBR_REC_END, 3, 0, '0);
  check_all("BEGIN_OPEN keeps the open slot");

  // A window read once STATUS.SLOTS has counted the END down returns its result
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 2 * 7, 144'h4);
  offer(OBR_REC_END, 4, 0, '0);
  begin
    logic [31:0] status;
    int unsigned reads = 0;
    do begin
      host.read(16'(REG_STATUS), status);
      reads++;
    end while (status[12:8] != 0 && reads < 20);
    if (status[12:8] != 0) error("STATUS.SLOTS never counted the END down");
    for (int unsigned index = 0; index < 5; index++)
      reg_check(REG_WINDOW + 32 * 4 + 4 * index, "window after SLOTS fell");
  end

  // fs_ready_o does not follow fs_valid_i or the record within a cycle
  offer(OBR_REC_BEGIN, 2, 0, '0, 1'b1);
  for (int unsigned i = 0; i < 12; i++) begin
    logic ready_valid;
    fs_valid = 1'b1;
    fs_kind  = 2'(i);
    fs_mem   = 7'(i % 3 == 0 ? 2 : i);
    #1;
    ready_valid = fs_ready;
    fs_valid = 1'b0;
    fs_kind  = 2'(i + 1);
    fs_mem   = 7'(i + 5);
    #1;
    if (fs_ready !== ready_valid) error($sformatf("fs_ready_o followed fs_valid_i in cycle %0d", cycle));
    @(negedge clk);
    if (i == 5) begin
      offer(OBR_REC_END, 2, 0, '0);
      offer(OBR_REC_BEGIN, 2, 0, '0);
    end
  end
  host.align();
  offer(OBR_REC_END, 2, 0, '0);
  check_all("fs_ready_o apart from fs_valid_i");

  // IRQ_STATUS clear meeting a set keeps the bit
  for (int offset = -6; offset < 5; offset++) begin
    logic [31:0] value;
    fork
      begin
        wait_cycles(offset < 0 ? -offset : 0);
        host.write(16'(REG_IRQ_STATUS), 32'h10);
      end
      begin
        wait_cycles(offset > 0 ? offset : 0);
        offer(OBR_REC_END, 3, 0, '0);
      end
    join
    settle();
    host.read(16'(REG_IRQ_STATUS), value);
    progress($sformatf("W1C and set at offset %0d, IRQ_STATUS reads %08h", offset, value));
    if (offset >= 2 && !value[OBR_IRQ_STREAM])
      error($sformatf("IRQ_STATUS.STREAM lost at offset %0d", offset));
    ref_model.irq_status[OBR_IRQ_STREAM] = value[OBR_IRQ_STREAM];
  end
  check_all("IRQ_STATUS clear meeting a set");
endtask

// Fuse records against the spares of loaded segments
task automatic test_remap();
  /* verilator no_inline_task */
  obr_record_t record = '0;
  bit [31:0] word;
  blank_fuse();
  record.kind  = OBR_KIND_ROW;
  record.mem   = 7'd0;
  record.index = 1'b0;
  record.addr  = 14'd5;
  preload_fuse(0, encode(record));
  cold_boot();
  check_all("cold boot from one record");

  // Add a later record for the same spare, a corrected, an uncorrectable and an uncommitted word
  record.addr = 14'd9;
  preload_fuse(1, encode(record));
  record.kind  = OBR_KIND_IO;
  record.mem   = 7'd1;
  record.addr  = 14'd3;
  word = encode(record);
  word[12] = ~word[12];
  preload_fuse(2, word);
  record.kind = OBR_KIND_ROW;
  record.addr = 14'd6;
  word = encode(record);
  word[4] = ~word[4];
  word[7] = ~word[7];
  preload_fuse(3, word);
  record.kind  = OBR_KIND_IO;
  record.mem   = 7'd2;
  record.index = 1'b1;
  record.addr  = 14'd40;
  preload_fuse(5, encode(record) & 32'h3FFF_FFFF);

  // Warm boot keeps the loaded address and clears its fused flag
  block_reset(1'b0);
  check_all("warm boot, a later record for a loaded spare");
  if (ref_model.rows[0].row[0].addr != 5 || ref_model.rows[0].row[0].fused)
    error("model: the loaded spare did not keep its address unfused");

  // Cold boot takes the later record
  block_reset(1'b1);
  check_all("cold boot, the later record wins");
  if (ref_model.rows[0].row[0].addr != 9 || !ref_model.rows[0].row[0].fused)
    error("model: the later record did not win");
  if (!ref_model.rows[1].io[0].en || ref_model.rows[1].io[0].addr != 3 || ref_model.rows[1].row[0].en)
    error("model: corrected or uncorrectable word taken wrongly");
  if (ref_model.fuse_next != 6) error($sformatf("model FUSE_NEXT %0d, 6 expected", ref_model.fuse_next));
endtask

// Fuse timing fields at zero, odd widths and a change in mid-pulse
task automatic test_timing();
  /* verilator no_inline_task */
  int err;
  blank_fuse();
  cold_boot();

  // Zero fields act as 1, RETRY 0 gives no extra round
  analyze(0, 1);
  chain_load();
  reg_write(REG_FUSE_TIME0, 32'h0);
  reg_write(REG_FUSE_TIME1, 32'h0);
  program_fuses();
  check_all("program at zero timing");

  // Odd widths
  reg_write(REG_FUSE_TIME0, 32'h0203_0105);
  reg_write(REG_FUSE_TIME1, 32'h0001_0007);
  analyze(1, 1);
  chain_load();
  program_fuses();
  check_all("program at odd widths");

  // A PULSE written in mid-pulse applies from the next pulse
  reg_write(REG_FUSE_TIME1, 32'h0002_0010);
  analyze(2, 1);
  chain_load();
  unlock();
  command(32'h2, 1'b0, 1'b0, err);
  while (!fuse_pgm) @(negedge clk);
  host.align();
  host.write(16'(REG_FUSE_TIME1), 32'h0002_0009);
  void'(ref_model.reg_write(REG_FUSE_TIME1, 32'h0002_0009, 4'hF, 3'b001));
  if (!fuse_pgm) error("the pulse ended before the FUSE_TIME1 write");
  while (fuse_supply) @(negedge clk);
  sync_fuse_timing();
  host.align();
  wait_idle();
  ref_model.program_spares();
  check_all("PULSE changed in mid-pulse");

  block_reset(1'b1);
  check_all("cold boot at the reset timing");
endtask

// STATUS.SLOTS counts open and closing slots and a BEGIN taken that waits for its slot, and
// once it has counted an END's slot down the table window returns that END's result

// Hand-off between the stream thread and the APB thread of one try
bit slots_begun = 1'b0;
bit slots_release = 1'b0;
longint unsigned slots_begin_at = 0;

// Three rows of a memory, each with three failing bits of its own. Every order of R, R, C, C
// runs out of letters on the third row, so a memory of at most two spare rows and two spare
// IOs is unrepairable.
task automatic fail_three_rows(int unsigned mem);
  /* verilator no_inline_task */
  for (int unsigned i = 0; i < 3; i++) begin
    bit [OBR_MAX_WIDTH-1:0] mask = '0;
    for (int unsigned j = 0; j < 3; j++) mask[3*i+j] = 1'b1;
    offer(OBR_REC_FAIL, mem, (5 * i + 1) * GEOM[mem].row_mux, mask);
  end
endtask

// Read STATUS back to back, from a falling edge, until SLOTS reads 0, every SLOTS at most
// NUM_SLOTS, then read the STATE word of a memory's window. The edges at which the reads
// sampled are counted from the edge at which the BEGIN under test was taken.
task automatic slots_poll_zero(int unsigned mem, string what, output logic [31:0] state_word,
                               output int zero_at, output string seen);
  /* verilator no_inline_task */
  logic [31:0] status;
  int unsigned reads = 0;
  seen = "";
  do begin
    host.read(16'(REG_STATUS), status);
    reads++;
    zero_at = int'(cycle - 1 - slots_begin_at);
    seen = {seen, $sformatf(" %0d@+%0d", status[12:8], zero_at)};
    if (status[12:8] > NUM_SLOTS)
      error($sformatf("%s: STATUS.SLOTS reads %0d at edge +%0d, above NUM_SLOTS %0d", what,
                      status[12:8], zero_at, NUM_SLOTS));
  end while (status[12:8] != 0 && reads < 40);
  if (status[12:8] != 0) error($sformatf("%s: STATUS.SLOTS never read 0:%s", what, seen));
  read_window(REG_WINDOW + 32 * mem, what, state_word);
endtask

// Check the model's word against the window word read once SLOTS fell to 0
function automatic void slots_check_window(int unsigned mem, string what, logic [31:0] state_word,
                                           int zero_at, string seen, int unsigned expected_state);
  bit [31:0] expected = ref_model.window_word(ref_model.rows[mem], 0);
  if (expected != expected_state)
    error($sformatf("%s: model gives STATE %0d for memory %0d, %0d expected", what, expected, mem,
                    expected_state));
  if (state_word !== expected)
    error($sformatf({"%s: STATUS.SLOTS read 0 at edge +%0d after the BEGIN was taken, then the ",
                     "window STATE of memory %0d reads %0d, %0d (the last END's result) expected; ",
                     "SLOTS@edge:%s"}, what, zero_at, mem, state_word, expected, seen));
endfunction

// BEGIN, three failing rows and END of a memory, an idle gap, then BEGIN and END of the same
// memory. STATUS is read from offset cycles after the second BEGIN was taken.
task automatic slots_try_same(int unsigned mem, int unsigned gap, int unsigned offset);
  /* verilator no_inline_task */
  string what = $sformatf("same memory %0d, gap %0d, offset %0d", mem, gap, offset);
  logic [31:0] state_word;
  int zero_at;
  string seen;
  offer(OBR_REC_BEGIN, mem, 0, '0);
  fail_three_rows(mem);
  offer(OBR_REC_END, mem, 0, '0);
  if (ref_model.rows[mem].state != OBR_STATE_UNREPAIRABLE)
    error($sformatf("%s: model gives state %0d after the first END, UNREPAIRABLE expected", what,
                    ref_model.rows[mem].state));
  slots_begun = 1'b0;
  wait_cycles(gap);
  fork
    begin
      offer(OBR_REC_BEGIN, mem, 0, '0);
      slots_begin_at = last_take_cycle;
      slots_begun = 1'b1;
      offer(OBR_REC_END, mem, 0, '0);
    end
    begin
      wait (slots_begun);
      wait_cycles(offset);
      slots_poll_zero(mem, what, state_word, zero_at, seen);
    end
  join
  progress($sformatf("%s: SLOTS@edge:%s, window STATE %0d", what, seen, state_word));
  slots_check_window(mem, what, state_word, zero_at, seen, OBR_STATE_CLEAN);
  settle();
  reg_check(REG_STATUS, what);
endtask

// Every slot busy: memory a open, memory m closing after an unrepairable analysis. A BEGIN of
// memory b finds no free slot and waits inside the analyzer or with fs_ready_o low. From its
// take until END is sent, SLOTS counts a and b and reads NUM_SLOTS. Then END b and END a, and
// once SLOTS reads 0 the windows of a, b and m hold their last results.
task automatic slots_try_busy(int unsigned a, int unsigned m, int unsigned b, int unsigned gap,
                              int unsigned offset);
  /* verilator no_inline_task */
  string what = $sformatf("busy slots, memories %0d %0d %0d, gap %0d, offset %0d", a, m, b, gap,
                          offset);
  logic [31:0] state_word;
  int zero_at;
  string seen;
  string busy_seen = "";
  offer(OBR_REC_BEGIN, a, 0, '0);
  offer(OBR_REC_BEGIN, m, 0, '0);
  fail_three_rows(m);
  offer(OBR_REC_END, m, 0, '0);
  if (ref_model.slots.num() != NUM_SLOTS - 1 || ref_model.rows[m].state != OBR_STATE_UNREPAIRABLE)
    error($sformatf("%s: model has %0d open slots and state %0d for memory %0d", what,
                    ref_model.slots.num(), ref_model.rows[m].state, m));
  slots_begun   = 1'b0;
  slots_release = 1'b0;
  wait_cycles(gap);
  fork
    begin
      offer(OBR_REC_BEGIN, b, 0, '0);
      slots_begin_at = last_take_cycle;
      slots_begun = 1'b1;
      wait (slots_release);
      offer(OBR_REC_END, b, 0, '0);
      offer(OBR_REC_END, a, 0, '0);
    end
    begin
      logic [31:0] status;
      wait (slots_begun);
      wait_cycles(offset);
      // Five reads span 15 cycles, beyond the 8 cycles a BEGIN may wait
      for (int unsigned i = 0; i < 5; i++) begin
        int at;
        int unsigned expected = ref_model.slots.num();
        host.read(16'(REG_STATUS), status);
        at = int'(cycle - 1 - slots_begin_at);
        busy_seen = {busy_seen, $sformatf(" %0d@+%0d", status[12:8], at)};
        if (status[12:8] != expected)
          error($sformatf({"%s: STATUS.SLOTS reads %0d at edge +%0d after BEGIN of memory %0d was ",
                           "taken, %0d expected (memory %0d open, the BEGIN taken)"}, what,
                          status[12:8], at, b, expected, a));
      end
      slots_release = 1'b1;
      slots_poll_zero(b, what, state_word, zero_at, seen);
    end
  join
  progress($sformatf("%s: SLOTS@edge:%s, then%s, window STATE %0d", what, busy_seen, seen,
                     state_word));
  slots_check_window(b, what, state_word, zero_at, seen, OBR_STATE_CLEAN);
  for (int unsigned index = 0; index < 5; index++) begin
    reg_check(REG_WINDOW + 32 * a + 4 * index, what);
    reg_check(REG_WINDOW + 32 * m + 4 * index, what);
  end
  settle();
  reg_check(REG_STATUS, what);
endtask

task automatic test_slots_ready();
  /* verilator no_inline_task */
  blank_fuse();
  cold_boot();
  clear_status();
  if (GEOM[0].spare_rows > 2 || GEOM[0].spare_ios > 2 || GEOM[0].width < 9)
    error("memory 0 does not fit three rows of three failing bits");

  // A read samples one edge in three. Offsets 0 to 7 put a sample on every edge from 3 to 10
  // after the BEGIN was taken, beyond the 8 cycles it may wait. The gap of the stimulus is one
  // idle cycle; gaps 0 and 2 move the BEGIN against the END's table write.
  for (int unsigned gap = 0; gap < 3; gap++) begin
    for (int unsigned offset = 0; offset < 8; offset++) slots_try_same(0, gap, offset);
  end
  check_all("BEGIN after END of the same memory");
  clear_status();

  // A BEGIN of another memory that finds every slot busy and one closing
  if (NUM_SLOTS == 2) begin
    for (int unsigned gap = 0; gap < 3; gap++) begin
      for (int unsigned offset = 0; offset < 4; offset++) slots_try_busy(4, 0, 1, gap, offset);
    end
    check_all("BEGIN of another memory behind a closing slot");
  end else begin
    progress("busy-slot variant skipped, it needs NUM_SLOTS 2");
  end
endtask

// PGM_NOT_BLANK moves FUSE_NEXT past the word that is not blank
task automatic test_pgm_not_blank();
  /* verilator no_inline_task */
  obr_record_t record = '0;
  logic [31:0] status;
  logic [31:0] data;
  int unsigned w;
  blank_fuse();
  cold_boot();

  // One spare row for memory 4 (two spare rows, no spare IO), loaded into the memory
  offer(OBR_REC_BEGIN, 4, 0, '0);
  offer(OBR_REC_FAIL, 4, 2 * 9, 144'h1);
  offer(OBR_REC_END, 4, 0, '0);
  chain_load();
  if (!ref_model.rows[4].row[0].en || !ref_model.rows[4].row[0].in_mem ||
      ref_model.rows[4].row[0].addr != 9 || ref_model.rows[4].row[1].en)
    error("model: memory 4 did not get spare row 0 for row 9 in the memory");
  check_all("spare row loaded");
  clear_status();

  // A cell of word w = FUSE_NEXT stuck at 1
  w = ref_model.fuse_next;
  host.read(16'(REG_STATUS), status);
  if (int'(status[31:16]) != w) error($sformatf("FUSE_NEXT reads %0d, %0d expected", status[31:16], w));
  stuck_bit(w, 3);
  progress($sformatf("bit 3 of fuse word %0d reads 1", w));

  // The first PROGRAM stops with PGM_NOT_BLANK and moves FUSE_NEXT to w + 1
  program_fuses();
  if (ref_model.fuse_next != w + 1 || ref_model.err_status != 32'(1) << ERR_PGM_NOT_BLANK ||
      ref_model.counters[CNT_RECORDS] != 0)
    error("model: PGM_NOT_BLANK with FUSE_NEXT w + 1 and no record expected");
  host.read(16'(REG_ERR_STATUS), data);
  if (data != 32'(1) << ERR_PGM_NOT_BLANK)
    error($sformatf("first PROGRAM: ERR_STATUS reads %08h, PGM_NOT_BLANK alone expected", data));
  host.read(16'(REG_STATUS), status);
  if (int'(status[31:16]) != w + 1)
    error($sformatf("first PROGRAM stopped with PGM_NOT_BLANK at word %0d: FUSE_NEXT reads %0d, %0d expected",
                    w, status[31:16], w + 1));
  check_all("PROGRAM stopped at a word that is not blank");
  clear_status();

  // The second PROGRAM commits the record at w + 1
  program_fuses();
  record.kind  = OBR_KIND_ROW;
  record.mem   = 7'd4;
  record.index = 1'b0;
  record.addr  = 14'd9;
  if (ref_model.fuse_next != w + 2 || ref_model.counters[CNT_RECORDS] != 1 ||
      ref_model.fuse[w+1] != encode(record) || !ref_model.rows[4].row[0].fused)
    error("model: the record at w + 1 expected");
  host.read(16'(REG_ERR_STATUS), data);
  if (data[ERR_PGM_NOT_BLANK])
    error($sformatf("second PROGRAM stopped with PGM_NOT_BLANK again, ERR_STATUS %08h", data));
  host.read(16'(REG_RECORDS), data);
  if (data != 1) error($sformatf("second PROGRAM: RECORDS reads %0d, 1 expected", data));
  host.read(16'(REG_STATUS), status);
  if (int'(status[31:16]) != w + 2)
    error($sformatf("second PROGRAM: FUSE_NEXT reads %0d, %0d expected", status[31:16], w + 2));
  if (u_fuse.peek(w + 1) != encode(record))
    error($sformatf("second PROGRAM: fuse word %0d is %08h, %08h expected", w + 1,
                    u_fuse.peek(w + 1), encode(record)));
  read_window(REG_WINDOW + 32 * 4 + 4, "second PROGRAM", data);
  if (!data[29] || data[13:0] != 9)
    error($sformatf("second PROGRAM: ROW0 of memory 4 reads %08h, row 9 FUSED expected", data));
  check_all("PROGRAM after the word that is not blank");

  // A cold boot skips the word that is not blank and takes the record
  block_reset(1'b1);
  if (ref_model.fuse_next != w + 2) error("model: FUSE_NEXT w + 2 after the cold boot expected");
  check_all("cold boot after the word that is not blank");
endtask

// Test dispatch
task automatic run_test(string name);
  /* verilator no_inline_task */
  case (name)
    "boot": test_boot();
    "image": test_image();
    "soft": test_soft();
    "program": test_program();
    "verify": test_verify();
    "abort": test_abort();
    "chain": test_chain();
    "reset": test_reset();
    "full": test_full();
    "lock": test_lock();
    "commands": test_commands();
    "stream": test_stream();
    "regs": test_regs();
    "corners": test_corners();
    "random": test_random();
    "loader": test_loader();
    "stalls": test_stalls();
    "remap": test_remap();
    "timing": test_timing();
    "slots_ready": test_slots_ready();
    "pgm_not_blank": test_pgm_not_blank();
    default: error($sformatf("unknown test %s", name));
  endcase
endtask
