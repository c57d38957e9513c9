// Checks on the stream, the table port and the control interface

obr_row_t table_now[NUM_MEMS];
bit table_known[NUM_MEMS];
bit in_reset = 1'b1;
bit ana_waiting = 1'b0;
logic ana_last_we;
logic [AW-1:0] ana_last_addr;
obr_row_t ana_last_wdata;
bit win_waiting = 1'b0;
int ana_read_mem = -1;
int win_read_mem = -1;
int ldr_read_mem = -1;
obr_row_t ana_read_expect;
obr_row_t win_read_expect;
obr_row_t ldr_read_expect;
bit ana_read_known;
bit win_read_known;
bit ldr_read_known;
int unsigned last_ana_grant = 0;
int unsigned last_win_grant = 0;
int unsigned records_taken = 0;
int unsigned window_first = 0;
bit trace_port = 1'b0;
int unsigned analyzer_first = 0;
int unsigned slot_checks = 0;
int unsigned slot_checks_closing = 0;
int unsigned begins_after_end = 0;
int unsigned begins_while_full = 0;

initial begin
  trace_port = $test$plusargs("trace_port");
  foreach (table_known[k]) table_known[k] = 1'b0;
end

// Compare a granted table write of the analyzer with the next expected one
function automatic void check_write(int mem, obr_row_t row);
  ana_write_t expect_write;
  if (ref_model.writes.size() == 0) begin
    fail($sformatf("unexpected table write of memory %0d: %s", mem, row_text(row)));
    return;
  end
  expect_write = ref_model.writes.pop_front();
  if (expect_write.mem != mem) begin
    fail($sformatf("table write of memory %0d, expected memory %0d", mem, expect_write.mem));
  end else if (expect_write.row != row) begin
    fail($sformatf(
         "table write of memory %0d\n  expected %s\n  seen     %s",
         mem,
         row_text(
             expect_write.row
         ),
         row_text(
             row
         )
         ));
  end
  if (expect_write.tag >= 0) exact_written(expect_write.tag, row, expect_write.row);
endfunction

// Look for an END of the memory that is still to write its row. The oldest END is skipped
// when its write is granted in this cycle.
function automatic bit write_owed(int mem, bit write_now);
  foreach (ref_model.writes[i]) begin
    if (!(write_now && i == 0) && ref_model.writes[i].mem == mem) return 1'b1;
  end
  return 1'b0;
endfunction

// Report a slot count below the open and closing slots of records taken earlier
function automatic void slot_count_error(int open_count, int closing_count, bit write_now);
  int oldest = write_now ? 1 : 0;
  if (ctl.slots_open == 0 && closing_count > 0)
    fail($sformatf(
         "slots_open 0 while %0d END records taken earlier have not written, the first of memory %0d",
         closing_count,
         ref_model.writes[oldest].mem
         ));
  else if (ctl.slots_open == 0)
    fail($sformatf("slots_open 0 while %0d BEGIN records taken earlier hold slots", open_count));
  else
    fail($sformatf(
         "slots_open %0d below the %0d open and %0d closing slots of the model",
         ctl.slots_open,
         open_count,
         closing_count
         ));
endfunction

// Check read data one cycle after the grant
function automatic void check_read(string user, int mem, bit known, obr_row_t expect_row,
                                   logic rvalid, obr_row_t rdata);
  if (mem < 0) begin
    if (rvalid) fail($sformatf("%s rvalid without a granted read", user));
    return;
  end
  if (!rvalid) fail($sformatf("%s read of memory %0d: no rvalid in the next cycle", user, mem));
  else if (known && rdata != expect_row)
    fail($sformatf(
         "%s read of memory %0d\n  expected %s\n  seen     %s",
         user,
         mem,
         row_text(
             expect_row
         ),
         row_text(
             rdata
         )
         ));
endfunction

always @(posedge clk) begin
  if (!rst_n) begin
    if (fs_ready) fail("fs_ready_o high in reset");
    // Forget the rows that an END may or may not have written before the reset
    if (!in_reset) begin
      foreach (ref_model.writes[i]) begin
        table_known[ref_model.writes[i].mem] = 1'b0;
        ref_model.table_known[ref_model.writes[i].mem] = 1'b0;
      end
      ref_model.reset();
    end
    in_reset = 1'b1;
    ana_waiting = 1'b0;
    win_waiting = 1'b0;
    ana_read_mem = -1;
    win_read_mem = -1;
    ldr_read_mem = -1;
  end else begin
    int grants;
    bit write_now;
    int open_count;
    int closing_count;
    in_reset = 1'b0;

    // Read data of last cycle's grants
    check_read("analyzer", ana_read_mem, ana_read_known, ana_read_expect, ana_port.rvalid,
               ana_port.rdata);
    check_read("window", win_read_mem, win_read_known, win_read_expect, win_port.rvalid,
               win_port.rdata);
    check_read("loader", ldr_read_mem, ldr_read_known, ldr_read_expect, ldr_port.rvalid,
               ldr_port.rdata);
    ana_read_mem = -1;
    win_read_mem = -1;
    ldr_read_mem = -1;

    // Check the slot count before this cycle's records reach the model
    write_now = ana_port.req && ana_port.gnt && ana_port.we;
    open_count = ref_model.open_slots.num();
    closing_count = ref_model.writes.size() - int'(write_now);
    if (closing_count < 0) closing_count = 0;
    slot_checks++;
    if (closing_count > 0) slot_checks_closing++;
    if (int'(ctl.slots_open) < open_count + closing_count && int'(ctl.slots_open) < int'(NUM_SLOTS))
      slot_count_error(open_count, closing_count, write_now);

    // Count the BEGIN records that may wait for a closing slot after they are taken
    if (fs_valid && fs_ready && fs_kind == OBR_REC_BEGIN
        && ref_model.judge(int'(fs_kind), int'(fs_mem), 0, '0) == '0) begin
      if (write_owed(int'(fs_mem), write_now)) begins_after_end++;
      else if (closing_count > 0 && open_count + closing_count >= int'(NUM_SLOTS))
        begins_while_full++;
    end

    // Stream
    if (fs_valid && fs_ready) begin
      records_taken++;
      if (ctl.hold) fail("record taken while hold is high");
      if (!ctl.ana_busy) fail("ana_busy low in a cycle that takes a record");
      void'(ref_model.take(int'(fs_kind), int'(fs_mem), int'(fs_addr), word_t'(fs_mask), fs_tag));
    end
    if (ctl.hold && fs_ready) fail("fs_ready_o high while hold is high");
    if (ctl.cmd_clear) ref_model.clear();

    // Table port: one grant a cycle, in the order of the specification
    if (trace_port && (ana_port.req || win_port.req || fs_valid))
      $display(
          "trace: %0d rec %0d/%0d %0d %0d ana %0d/%0d %0d %0d win %0d/%0d %0d clr %0d hold %0d slot %0d",
          cycle,
          fs_valid,
          fs_ready,
          fs_kind,
          fs_mem,
          ana_port.req,
          ana_port.gnt,
          ana_port.we,
          ana_port.addr,
          win_port.req,
          win_port.gnt,
          win_port.addr,
          ctl.cmd_clear,
          ctl.hold,
          ctl.slots_open
      );
    grants = int'(ana_port.gnt) + int'(win_port.gnt) + int'(ldr_port.gnt);
    if (ana_port.gnt && !ana_port.req) fail("analyzer grant without a request");
    if (win_port.gnt && !win_port.req) fail("window grant without a request");
    if (ldr_port.gnt && !ldr_port.req) fail("loader grant without a request");
    if (grants > 1) fail("more than one table grant in a cycle");
    if (grants == 0 && (ana_port.req || win_port.req || ldr_port.req))
      fail("table port idle with a request");
    if (ana_port.req && win_port.req) begin
      if (win_waiting) window_first++;
      else analyzer_first++;
    end
    if (win_port.req && win_waiting && !win_port.gnt)
      fail("window read not granted after waiting one cycle");
    if (ana_port.req && win_port.req && !win_waiting && !ana_port.gnt)
      fail("fresh window read granted ahead of the analyzer");
    if (ldr_port.gnt && (ana_port.req || win_port.req))
      fail("loader granted ahead of another user");

    // Analyzer request held until granted
    if (ana_waiting) begin
      if (!ana_port.req) fail("analyzer dropped a request before its grant");
      else if (ana_port.we != ana_last_we || ana_port.addr != ana_last_addr
               || (ana_port.we && ana_port.wdata != ana_last_wdata))
        fail("analyzer changed a request before its grant");
    end
    ana_waiting = ana_port.req && !ana_port.gnt;
    ana_last_we = ana_port.we;
    ana_last_addr = ana_port.addr;
    ana_last_wdata = ana_port.wdata;
    win_waiting = win_port.req && !win_port.gnt;

    // Granted accesses
    if (ana_port.req && ana_port.gnt) begin
      last_ana_grant = cycle;
      if (int'(ana_port.addr) >= int'(NUM_MEMS)) begin
        fail($sformatf("analyzer access to row %0d", ana_port.addr));
      end else if (ana_port.we) begin
        check_write(int'(ana_port.addr), ana_port.wdata);
        table_now[ana_port.addr]   = ana_port.wdata;
        table_known[ana_port.addr] = 1'b1;
      end else begin
        ana_read_mem = int'(ana_port.addr);
        ana_read_known = table_known[ana_port.addr];
        ana_read_expect = table_now[ana_port.addr];
      end
    end
    if (win_port.req && win_port.gnt && int'(win_port.addr) < int'(NUM_MEMS)) begin
      last_win_grant = cycle;
      win_read_mem = int'(win_port.addr);
      win_read_known = table_known[win_port.addr];
      win_read_expect = table_now[win_port.addr];
    end
    if (ldr_port.req && ldr_port.gnt && int'(ldr_port.addr) < int'(NUM_MEMS)) begin
      if (ldr_port.we) begin
        table_now[ldr_port.addr]   = ldr_port.wdata;
        table_known[ldr_port.addr] = 1'b1;
      end else begin
        ldr_read_mem = int'(ldr_port.addr);
        ldr_read_known = table_known[ldr_port.addr];
        ldr_read_expect = table_now[ldr_port.addr];
      end
    end

    // Error strobes, one record each, in record order
    if (ctl.err_ana != '0) begin
      if ($countones(ctl.err_ana) != 1) begin
        fail($sformatf("err_ana %h has more than one bit", ctl.err_ana));
      end else if (ref_model.errors.size() == 0) begin
        fail($sformatf("unexpected err_ana %h", ctl.err_ana));
      end else begin
        obr_err_t expect_err;
        expect_err = ref_model.errors.pop_front();
        if (expect_err != ctl.err_ana)
          fail($sformatf("err_ana %h, expected %h", ctl.err_ana, expect_err));
      end
    end

    // Analysis events, evt_unrepairable with the evt_analysis of its END
    if (ctl.evt_analysis) begin
      if (ref_model.events.size() == 0) begin
        fail("unexpected evt_analysis");
      end else begin
        bit expect_unrepairable;
        expect_unrepairable = ref_model.events.pop_front();
        if (ctl.evt_unrepairable != expect_unrepairable)
          fail($sformatf(
               "evt_unrepairable %0d with evt_analysis, expected %0d",
               ctl.evt_unrepairable,
               expect_unrepairable
               ));
      end
    end else if (ctl.evt_unrepairable) begin
      fail("evt_unrepairable without evt_analysis");
    end

    if (ctl.slots_open != 0 && !ctl.ana_busy) fail("ana_busy low with a slot open");
    if (!ctl.ana_busy && ref_model.open_slots.num() != 0)
      fail("ana_busy low while the stream has a slot open");
    if (!ctl.ana_busy && ref_model.writes.size() != 0)
      fail("ana_busy low while an END has not written its row");
    if (!ctl.ana_busy && ref_model.errors.size() != 0)
      fail("ana_busy low while a dropped record has not strobed its error");
    if (int'(ctl.slots_open) > int'(NUM_SLOTS))
      fail($sformatf("slots_open %0d above NUM_SLOTS", ctl.slots_open));
  end
end

// Wait for the analyzer to go quiet, then compare what it owes and its slot count
task automatic settle(string step, int cycles = 12);
  idle(cycles);
  if (ref_model.writes.size() != 0)
    fail($sformatf("%s: %0d table writes missing", step, ref_model.writes.size()));
  if (ref_model.events.size() != 0)
    fail($sformatf("%s: %0d evt_analysis missing", step, ref_model.events.size()));
  if (ref_model.errors.size() != 0)
    fail($sformatf("%s: %0d err_ana strobes missing", step, ref_model.errors.size()));
  ref_model.writes.delete();
  ref_model.events.delete();
  ref_model.errors.delete();
  if (int'(ctl.slots_open) != ref_model.open_slots.num())
    fail($sformatf(
         "%s: slots_open %0d, expected %0d", step, ctl.slots_open, ref_model.open_slots.num()));
  if (ctl.ana_busy != (ref_model.open_slots.num() != 0))
    fail($sformatf(
         "%s: ana_busy %0d with %0d slots open", step, ctl.ana_busy, ref_model.open_slots.num()));
endtask
