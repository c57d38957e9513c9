// Directed stream cases: waits, window reads, stream errors, CLEAR, hold and reset

localparam int MEM_A = 6;
localparam int MEM_B = 9;
localparam int MEM_NARROW = 2;
localparam int MEM_SMALL = 0;
localparam int CLEAR_BOUND = 16;
localparam int WAIT_BOUND = 8;

bit random_ctl = 1'b0;
bit hold_request = 1'b0;
int clear_requests = 0;
int hold_left = 0;
int unsigned random_clears = 0;
bit relative_seen[int];

// Drive CLEAR strobes and hold, from requests of the next cycle and at random
always @(posedge clk) begin
  if (clear_requests > 0) begin
    ctl.cmd_clear <= 1'b1;
    clear_requests--;
  end else begin
    ctl.cmd_clear <= random_ctl && rst_n && !ctl.cmd_clear && prng.below(1000) < 5;
    if (random_ctl && ctl.cmd_clear) random_clears++;
  end
  if (hold_left > 0) hold_left--;
  else if (random_ctl && prng.below(1000) < 10) hold_left = 1 + prng.below(4);
  ctl.hold <= hold_request || hold_left > 0;
end

// Memories other than MEM_A and MEM_B, in order
function automatic int other_mem(int index);
  int mem = 0;
  for (int k = 0; k <= index; k++) begin
    if (k > 0) mem++;
    while (mem == MEM_A || mem == MEM_B) mem++;
  end
  return mem;
endfunction

function automatic word_t one_bit(int bit_index);
  return word_t'(1) << bit_index;
endfunction

function automatic word_t full_word(int mem);
  return (word_t'(1) << GEOM[mem].width) - 1;
endfunction

function automatic int random_addr(int mem);
  return prng.below(GEOM[mem].depth);
endfunction

function automatic word_t random_bit(int mem);
  return one_bit(prng.below(GEOM[mem].width));
endfunction

// Stream: FAIL records at one per cycle, one stall at most per BEGIN and END
task automatic stream_throughput();
  int mems[$];
  int waits = 0;
  int fail_waits = 0;
  int fail_cycles = 0;
  int fails = 0;
  int marks = 0;
  int count = NUM_SLOTS < NUM_MEMS ? NUM_SLOTS : NUM_MEMS;

  // One memory
  send(OBR_REC_BEGIN, MEM_A);
  waits += last_wait;
  for (int i = 0; i < 256; i++) begin
    send(OBR_REC_FAIL, MEM_A, random_addr(MEM_A), random_bit(MEM_A));
    waits += last_wait;
    if (i > 0) fail_waits += last_wait;
    fail_cycles += 1 + last_wait;
  end
  send(OBR_REC_END, MEM_A);
  waits += last_wait;
  send(OBR_REC_BAD, 0);
  waits += last_wait;
  $display("stream: 256 FAIL records in %0d cycles, %0d.%02d per cycle", fail_cycles,
           256 / fail_cycles, 256 * 100 / fail_cycles % 100);
  $display("stream: %0d stall cycles for one BEGIN and one END", waits);
  if (fail_waits != 0) fail($sformatf("back-to-back FAIL records stalled %0d cycles", fail_waits));
  if (waits > 2) fail($sformatf("one BEGIN and one END cost %0d stall cycles", waits));
  settle("throughput, one memory");

  // Every slot, the records of all memories interleaved
  waits = 0;
  fail_waits = 0;
  for (int k = 0; k < count; k++) begin
    mems.push_back(k);
    send(OBR_REC_BEGIN, k);
    waits += last_wait;
    marks++;
  end
  for (int i = 0; i < 400; i++) begin
    int mem = mems[prng.below(mems.size())];
    send(OBR_REC_FAIL, mem, random_addr(mem), random_bit(mem));
    waits += last_wait;
    if (i > 0) fail_waits += last_wait;
    fails++;
  end
  foreach (mems[k]) begin
    send(OBR_REC_END, mems[k]);
    waits += last_wait;
    marks++;
  end
  send(OBR_REC_BAD, 0);
  waits += last_wait;
  $display(
      "stream: %0d memories interleaved, %0d FAIL records, %0d stall cycles for %0d BEGIN and END",
      count, fails, waits, marks);
  if (fail_waits != 0) fail($sformatf("interleaved FAIL records stalled %0d cycles", fail_waits));
  if (waits > marks) fail($sformatf("%0d BEGIN and END cost %0d stall cycles", marks, waits));
  settle("throughput, interleaved");
endtask

// END then BEGIN: the BEGIN waits for the table write and sees its result
task automatic stream_end_begin();
  int row_words = GEOM[MEM_A].row_mux;
  for (int gap = 0; gap < 4; gap++) begin
    preload(MEM_A, '0);
    send(OBR_REC_BEGIN, MEM_A);
    send(OBR_REC_FAIL, MEM_A, 5 * row_words, full_word(MEM_A));
    send(OBR_REC_END, MEM_A);
    idle(gap);
    send(OBR_REC_BEGIN, MEM_A);
    $display("stream: BEGIN %0d cycles after END of the same memory waited %0d cycles", gap,
             last_wait);
    if (last_wait > WAIT_BOUND) fail($sformatf("BEGIN after END waited %0d cycles", last_wait));
    send(OBR_REC_FAIL, MEM_A, 5 * row_words + 1, full_word(MEM_A));
    send(OBR_REC_FAIL, MEM_A, 9 * row_words, full_word(MEM_A));
    send(OBR_REC_FAIL, MEM_A, 11 * row_words, one_bit(3));
    send(OBR_REC_END, MEM_A);
    send(OBR_REC_BAD, 0);
    settle("END then BEGIN, same memory");
  end

  // Another memory while every slot is open
  for (int k = 0; k < int'(NUM_SLOTS); k++) begin
    send(OBR_REC_BEGIN, k == 0 ? MEM_A : other_mem(k));
    send(OBR_REC_FAIL, k == 0 ? MEM_A : other_mem(k), 0, one_bit(1));
  end
  settle("every slot open");
  send(OBR_REC_END, MEM_A);
  send(OBR_REC_BEGIN, MEM_B);
  $display("stream: BEGIN of another memory after END with every slot open waited %0d cycles",
           last_wait);
  if (last_wait > WAIT_BOUND) fail($sformatf("BEGIN after END waited %0d cycles", last_wait));
  send(OBR_REC_FAIL, MEM_B, 7, one_bit(2));
  send(OBR_REC_END, MEM_B);
  for (int k = 1; k < int'(NUM_SLOTS); k++) send(OBR_REC_END, other_mem(k));
  settle("END then BEGIN, another memory");
endtask

// Send END, BEGIN and END of one memory back to back, with a window read of the memory queued
// offset cycles after the END is presented, none when offset is negative
task automatic end_begin_end(int mem, int fails, int offset);
  int row_words = GEOM[mem].row_mux;
  send(OBR_REC_BEGIN, mem);
  send(OBR_REC_FAIL, mem, 3 * row_words, full_word(mem));
  send(OBR_REC_FAIL, mem, 7 * row_words, one_bit(1));
  fork
    begin
      send(OBR_REC_END, mem);
      send(OBR_REC_BEGIN, mem);
      for (int i = 0; i < fails; i++) send(OBR_REC_FAIL, mem, (9 + i) * row_words, one_bit(i));
      send(OBR_REC_END, mem);
    end
    if (offset >= 0) begin
      idle(offset);
      win_queue.push_back(mem);
    end
  join
  settle("END, BEGIN and END of one memory");
endtask

// Fill every slot, then send END of one and BEGIN of another memory back to back, the window
// read queued as above
task automatic end_begin_other(int fails, int offset);
  for (int k = 0; k < int'(NUM_SLOTS); k++) begin
    int mem = k == 0 ? MEM_A : other_mem(k);
    send(OBR_REC_BEGIN, mem);
    send(OBR_REC_FAIL, mem, 2 * GEOM[mem].row_mux, one_bit(0));
  end
  fork
    begin
      send(OBR_REC_END, MEM_A);
      send(OBR_REC_BEGIN, MEM_B);
      for (int i = 0; i < fails; i++) send(OBR_REC_FAIL, MEM_B, 4 + i, one_bit(i));
      send(OBR_REC_END, MEM_B);
    end
    if (offset >= 0) begin
      idle(offset);
      win_queue.push_back(MEM_A);
    end
  join
  for (int k = 1; k < int'(NUM_SLOTS); k++) send(OBR_REC_END, other_mem(k));
  settle("END and BEGIN with every slot busy");
endtask

// Send END of one memory, then BEGIN of two others, the second one near the END's table write
task automatic end_begin_two(int gap, int second_gap);
  int first = MEM_B;
  int second = other_mem(1);
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 6 * GEOM[MEM_A].row_mux, full_word(MEM_A));
  send(OBR_REC_END, MEM_A);
  idle(gap);
  send(OBR_REC_BEGIN, first);
  send(OBR_REC_FAIL, first, 1, one_bit(0));
  idle(second_gap);
  send(OBR_REC_BEGIN, second);
  send(OBR_REC_FAIL, second, 2, one_bit(1));
  send(OBR_REC_END, first);
  send(OBR_REC_END, second);
  send(OBR_REC_BAD, 0);
  settle("END, then BEGIN of two other memories");
endtask

// Slot count while a BEGIN waits for a closing slot, with and without a window read
task automatic stream_slot_count();
  int unsigned after_end = begins_after_end;
  int unsigned while_full = begins_while_full;

  // END, BEGIN and END of one memory
  for (int offset = -1; offset < 4; offset++) begin
    for (int fails = 0; fails < 2; fails++) end_begin_end(MEM_A, fails, offset);
  end
  $display("stream: END, BEGIN and END of one memory: %0d BEGIN records taken before the write",
           begins_after_end - after_end);

  // Every slot busy, one closing, and a BEGIN of another memory
  for (int offset = -1; offset < 4; offset++) begin
    for (int fails = 0; fails < 2; fails++) end_begin_other(fails, offset);
  end
  $display("stream: BEGIN with every slot busy and one closing: %0d taken before the write",
           begins_while_full - while_full);

  // Two BEGIN records around the table write of an END
  for (int gap = 0; gap < 5; gap++) begin
    for (int second_gap = 0; second_gap < 2; second_gap++) end_begin_two(gap, second_gap);
  end
  $display("stream: END, then BEGIN of two other memories at gaps of 0 to 4 cycles");
  $display("stream: slot count checked in %0d cycles, %0d of them with a slot closing",
           slot_checks, slot_checks_closing);
endtask

// BEGIN and END meeting a window read in every relative cycle
// BEGIN, END, END then BEGIN at gaps of 0 to 5 cycles and BEGIN then END of two memories,
// each meeting a window read in every relative cycle
task automatic stream_window();
  string names[4] = '{"BEGIN", "END", "END then BEGIN", "BEGIN then END"};
  int worst = 0;
  for (int kind = 0; kind < 4; kind++) begin
    for (int same = 0; same < 2; same++) begin
      for (int step = 0; step < (kind == 2 ? 48 : 8); step++) begin
        int offset = step % 8;
        int gap = step / 8;
        int waits = 0;
        int allowed = kind >= 2 ? 3 : 2;
        if (kind == 2 && NUM_SLOTS == 1) allowed += WAIT_BOUND;
        if (kind > 0) begin
          send(OBR_REC_BEGIN, MEM_A);
          send(OBR_REC_FAIL, MEM_A, prng.below(64), full_word(MEM_A));
          idle(4);
        end
        fork
          begin
            idle(3);
            if (kind == 0) begin
              send(OBR_REC_BEGIN, MEM_A);
              waits += last_wait;
              send(OBR_REC_FAIL, MEM_A, prng.below(64), full_word(MEM_A));
            end else if (kind == 3 && NUM_SLOTS > 1) begin
              send(OBR_REC_BEGIN, MEM_B);
              waits += last_wait;
              send(OBR_REC_END, MEM_A);
              waits += last_wait;
              send(OBR_REC_BAD, 0);
            end else begin
              send(OBR_REC_END, MEM_A);
              waits += last_wait;
              if (kind == 2) begin
                idle(gap);
                send(OBR_REC_BEGIN, MEM_B);
                waits += last_wait;
              end
              send(OBR_REC_BAD, 0);
            end
            waits += last_wait;
          end
          begin
            idle(offset);
            win_queue.push_back(same ? MEM_A : MEM_B);
          end
        join
        idle(4);
        relative_seen[int'(last_win_grant)-int'(last_ana_grant)] = 1'b1;
        if (waits > worst) worst = waits;
        if (waits > allowed)
          fail($sformatf(
               "%s with a window read at offset %0d stalled %0d cycles", names[kind], offset, waits
               ));
        if (kind == 0) send(OBR_REC_END, MEM_A);
        if (kind == 2 || (kind == 3 && NUM_SLOTS > 1)) send(OBR_REC_END, MEM_B);
        settle("window read");
      end
    end
  end
  begin
    string text = "";
    foreach (relative_seen[r]) text = {text, $sformatf(" %0d", r)};
    $display("stream: window grants relative to the analyzer's last grant:%s, worst stall %0d",
             text, worst);
    $display("stream: table port met by a window read: window first %0d, analyzer first %0d",
             window_first, analyzer_first);
  end
endtask

// Stream errors: exact strobes, first rule wins, no stall
task automatic stream_errors();
  int waits = 0;
  int narrow_depth = GEOM[MEM_NARROW].depth;
  int narrow_width = GEOM[MEM_NARROW].width;
  send(OBR_REC_BEGIN, MEM_NARROW);
  send(OBR_REC_FAIL, MEM_NARROW, 4, one_bit(0));

  // A burst of dropped and good records, back to back
  send(OBR_REC_BAD, MEM_NARROW);
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_NARROW, narrow_depth, one_bit(0));
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_NARROW, 16383, one_bit(0));
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_NARROW, 5, one_bit(narrow_width));
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_NARROW, 5, one_bit(MAX_W - 1) | one_bit(1));
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_NARROW, narrow_depth - 1, one_bit(narrow_width - 1));
  waits += last_wait;
  send(OBR_REC_BEGIN, MEM_NARROW);
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_SMALL, 3, one_bit(1));
  waits += last_wait;
  send(OBR_REC_END, MEM_SMALL);
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_SMALL, GEOM[MEM_SMALL].depth, one_bit(0));
  waits += last_wait;
  send(OBR_REC_FAIL, MEM_SMALL, 3, one_bit(GEOM[MEM_SMALL].width));
  waits += last_wait;
  send(OBR_REC_BAD, 127);
  waits += last_wait;
  if (NUM_MEMS < 128) begin
    send(OBR_REC_BEGIN, NUM_MEMS);
    waits += last_wait;
    send(OBR_REC_FAIL, NUM_MEMS, 0, one_bit(0));
    waits += last_wait;
    send(OBR_REC_END, 127);
    waits += last_wait;
  end
  send(OBR_REC_FAIL, MEM_NARROW, 6, '0);
  waits += last_wait;
  send(OBR_REC_BEGIN, MEM_SMALL, 16383, '1);
  waits += last_wait;
  $display("stream: dropped records stalled the stream %0d cycles", waits);
  if (waits != 0) fail($sformatf("dropped records stalled the stream %0d cycles", waits));

  // Close with garbage in the ignored fields, then records for the closing slot
  send(OBR_REC_FAIL, MEM_SMALL, 9, one_bit(7));
  send(OBR_REC_END, MEM_SMALL, 16383, '1);
  send(OBR_REC_FAIL, MEM_SMALL, 9, one_bit(6));
  send(OBR_REC_END, MEM_SMALL);
  send(OBR_REC_END, MEM_NARROW, prng.next(), '1);
  send(OBR_REC_BAD, 0);
  settle("stream errors");
endtask

// Every slot open: BEGIN_FULL, then the rules after it
task automatic stream_full();
  int waits = 0;
  int spare_mem = NUM_SLOTS;
  for (int k = 0; k < int'(NUM_SLOTS); k++) begin
    send(OBR_REC_BEGIN, k);
    send(OBR_REC_FAIL, k, 1, one_bit(0));
  end
  settle("slots filled");
  send(OBR_REC_BEGIN, spare_mem);
  waits += last_wait;
  send(OBR_REC_FAIL, spare_mem, 1, one_bit(0));
  waits += last_wait;
  send(OBR_REC_END, spare_mem);
  waits += last_wait;
  send(OBR_REC_BEGIN, 0);
  waits += last_wait;
  if (NUM_MEMS < 128) begin
    send(OBR_REC_BEGIN, NUM_MEMS);
    waits += last_wait;
  end
  send(OBR_REC_BAD, 0);
  waits += last_wait;
  if (waits != 0) fail($sformatf("records refused with every slot open stalled %0d cycles", waits));
  settle("slot overflow");
  for (int k = 0; k < int'(NUM_SLOTS); k++) send(OBR_REC_END, k);
  settle("slots closed");
endtask

// Raise CLEAR for one cycle, from the next clock edge
task automatic pulse_clear();
  clear_requests++;
  idle(1);
endtask

// CLEAR: records taken before it finish, open slots close without a result
task automatic stream_clear();
  int second = NUM_SLOTS > 1 ? MEM_B : -1;

  // Open slots
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 3, full_word(MEM_A));
  if (second >= 0) begin
    send(OBR_REC_BEGIN, second);
    send(OBR_REC_FAIL, second, 3, one_bit(1));
  end
  settle("before CLEAR");
  pulse_clear();
  idle(1);
  send(OBR_REC_FAIL, MEM_A, 4, one_bit(0));
  $display("stream: a FAIL record right after CLEAR waited %0d cycles", last_wait);
  if (last_wait > CLEAR_BOUND) fail($sformatf("CLEAR held the stream %0d cycles", last_wait));
  settle("after CLEAR");
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 8, one_bit(2));
  send(OBR_REC_END, MEM_A);
  settle("analysis after CLEAR");

  // CLEAR in the cycle that takes an END
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 12, full_word(MEM_A));
  if (second >= 0) send(OBR_REC_BEGIN, second);
  settle("before CLEAR with END");
  pulse_clear();
  send(OBR_REC_END, MEM_A);
  if (last_wait == 0) $display("stream: END presented with CLEAR taken in that cycle");
  else $display("stream: END presented with CLEAR taken after it");
  settle("CLEAR with END");

  // CLEAR in the cycle after an END
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 16, one_bit(4));
  settle("before CLEAR after END");
  clear_requests++;
  send(OBR_REC_END, MEM_A);
  if (last_wait != 0) fail("END before CLEAR was not taken at once");
  settle("CLEAR after END");

  // CLEAR while a BEGIN waits for the END of its memory
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 20, full_word(MEM_A));
  settle("before CLEAR with a waiting BEGIN");
  send(OBR_REC_END, MEM_A);
  clear_requests++;
  send(OBR_REC_BEGIN, MEM_A);
  send(OBR_REC_FAIL, MEM_A, 24, full_word(MEM_A));
  send(OBR_REC_END, MEM_A);
  settle("CLEAR with a waiting BEGIN");

  // CLEAR with no slot open
  pulse_clear();
  idle(1);
  send(OBR_REC_BAD, 0);
  $display("stream: a record right after CLEAR with no slot open waited %0d cycles", last_wait);
  if (last_wait > CLEAR_BOUND) fail($sformatf("idle CLEAR held the stream %0d cycles", last_wait));
  settle("idle CLEAR");
endtask

// Hold: no record is taken while it is high
task automatic stream_hold();
  int waits = 0;
  send(OBR_REC_BEGIN, MEM_A);
  fork
    begin
      for (int i = 0; i < 40; i++) begin
        send(OBR_REC_FAIL, MEM_A, random_addr(MEM_A), random_bit(MEM_A));
        waits += last_wait;
      end
    end
    begin
      idle(5);
      hold_request = 1'b1;
      idle(6);
      hold_request = 1'b0;
    end
  join
  $display("stream: 40 FAIL records around a 6-cycle hold stalled %0d cycles", waits);
  if (waits > 8) fail($sformatf("hold of 6 cycles stalled the stream %0d cycles", waits));
  send(OBR_REC_END, MEM_A);

  // A BEGIN that arrives under hold
  hold_request = 1'b1;
  idle(1);
  fork
    send(OBR_REC_BEGIN, MEM_B);
    begin
      idle(4);
      hold_request = 1'b0;
    end
  join
  if (last_wait < 4) fail($sformatf("BEGIN under hold taken after %0d cycles", last_wait));
  send(OBR_REC_END, MEM_B);
  settle("hold");
endtask

// Reset in mid-stream, then a record in the first cycle after it
task automatic stream_reset();
  int waited = 0;
  send(OBR_REC_BEGIN, MEM_A);
  for (int i = 0; i < 10; i++) send(OBR_REC_FAIL, MEM_A, random_addr(MEM_A), random_bit(MEM_A));
  if (NUM_SLOTS > 1) send(OBR_REC_BEGIN, MEM_B);
  fs_valid = 1'b1;
  fs_kind = OBR_REC_FAIL;
  fs_addr = 1;
  fs_mask = 1;
  rst_n = 1'b0;
  idle(3);
  rst_n   = 1'b1;
  fs_kind = OBR_REC_BEGIN;
  fs_mem  = MEM_A;
  fs_tag  = -1;
  while (!fs_ready) begin
    idle(1);
    waited++;
  end
  idle(1);
  fs_valid = 1'b0;
  $display("stream: BEGIN presented in the first cycle after reset waited %0d cycles", waited);
  if (waited > 1) fail($sformatf("fs_ready_o low for %0d cycles after reset", waited));
  send(OBR_REC_FAIL, MEM_A, 2, one_bit(0));
  if (NUM_SLOTS > 1) send(OBR_REC_FAIL, MEM_B, 2, one_bit(0));
  send(OBR_REC_END, MEM_A);
  send(OBR_REC_BAD, 0);
  settle("reset");
endtask

// Preload the first memories with rows of random spares
task automatic preload_random(int count);
  for (int k = 0; k < count; k++) begin
    ana_map map = new(0, k, GEOM[k]);
    map.draw_base(prng);
    preload(k, map.base);
  end
endtask

// Random records of every kind with window reads, hold, CLEAR and reset
task automatic stream_random();
  int unsigned count = 3000;
  int unsigned resets = 0;
  int pool = NUM_MEMS < NUM_SLOTS + 3 ? NUM_MEMS : NUM_SLOTS + 3;
  void'($value$plusargs("records=%d", count));
  preload_random(pool);
  win_permille = 50;
  random_ctl   = 1'b1;
  for (int unsigned n = 0; n < count; n++) begin
    int pick = prng.below(100);
    int mem = prng.below(pool);
    int addr;
    word_t mask;
    if (prng.chance(3)) mem = NUM_MEMS < 128 ? NUM_MEMS + prng.below(128 - NUM_MEMS) : 127;
    addr = mem < int'(NUM_MEMS) ? random_addr(mem) : prng.below(16384);
    mask = mem < int'(NUM_MEMS) ? random_bit(mem) | random_bit(mem) : one_bit(0);
    if (prng.chance(4)) addr = prng.below(16384);
    if (prng.chance(4)) mask |= one_bit(prng.below(MAX_W));
    if (prng.chance(3)) mask = '0;
    if (pick < 10) send(OBR_REC_BEGIN, mem, addr, mask);
    else if (pick < 20) send(OBR_REC_END, mem, addr, mask);
    else if (pick < 22) send(OBR_REC_BAD, mem, addr, mask);
    else send(OBR_REC_FAIL, mem, addr, mask);
    if (prng.chance(20)) idle(1 + prng.below(3));

    // Reset now and then, then load known rows again
    if (prng.below(1000) < 3) begin
      rst_n = 1'b0;
      idle(1 + prng.below(3));
      rst_n = 1'b1;
      preload_random(pool);
      resets++;
    end
    if ((n + 1) % 1000 == 0) $display("stream: %0d random records, %0d errors", n + 1, errors);
  end
  random_ctl   = 1'b0;
  win_permille = 0;
  idle(8);
  $display("stream: %0d random records with %0d CLEAR strobes and %0d resets", count,
           random_clears, resets);
  foreach (ref_model.open_slots[mem]) send(OBR_REC_END, mem);
  settle("random records", 20);
endtask

task automatic run_stream();
  // Start from known rows
  for (int k = 0; k < int'(NUM_MEMS); k++) preload(k, '0);
  settle("preload");
  $display("stream: throughput");
  stream_throughput();
  $display("stream: END then BEGIN");
  stream_end_begin();
  $display("stream: slot count");
  stream_slot_count();
  $display("stream: window reads");
  stream_window();
  $display("stream: stream errors");
  stream_errors();
  $display("stream: slot overflow");
  stream_full();
  $display("stream: CLEAR");
  stream_clear();
  $display("stream: hold");
  stream_hold();
  $display("stream: reset");
  stream_reset();
  $display("stream: random records");
  stream_random();
  $display("stream: table port met by a window read: window first %0d, analyzer first %0d",
           window_first, analyzer_first);
  // With one slot the analyzer may never use the port in two cycles running, and then no
  // window read can wait for it
  if (analyzer_first == 0 || (window_first == 0 && NUM_SLOTS > 1))
    fail("the window read did not meet the analyzer both ways on the table port");
  $display("stream: %0d records taken, %0d dropped, %0d analyses, %0d window reads",
           ref_model.taken, ref_model.dropped, ref_model.analyses, win_reads);
  $display("stream: dropped as RANGE %0d, BEGIN_OPEN %0d, BEGIN_FULL %0d, NO_SLOT %0d",
           ref_model.count_range, ref_model.count_open, ref_model.count_full,
           ref_model.count_no_slot);
endtask
