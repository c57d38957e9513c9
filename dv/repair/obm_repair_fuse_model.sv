// Fuse macro model

module obm_repair_fuse_model #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned AW = 8
) (
    input  logic          clk_i,
    input  logic          rst_ni,
    input  logic [AW-1:0] addr_i,
    input  logic          read_i,
    output logic [  31:0] rdata_o,
    input  logic          pgm_i,
    input  logic [   4:0] bit_i,
    input  logic          supply_i
);

  /* verilator lint_off PROCASSINIT */
  /* verilator lint_off UNUSEDSIGNAL */

  // Timing under check, in cycles
  int unsigned t_read = 12;
  int unsigned t_setup = 4;
  int unsigned t_hold = 4;
  int unsigned t_gap = 4;
  int unsigned t_pulse = 64;

  // Results
  int unsigned errors = 0;
  int unsigned pulses = 0;
  int unsigned aborted = 0;
  int unsigned reads = 0;
  bit verbose = 1'b0;

  // Array and faulty cells
  bit [31:0] cells[WORDS];
  bit [31:0] dead[WORDS];
  bit [31:0] late[WORDS];
  bit [31:0] stuck[WORDS];
  int unsigned late_pulses[int unsigned];

  // Coin for aborted pulses, fixed seed
  bit [31:0] coin_state = 32'h1F2E_3D4C;

  // Strobe history, the previous cycle and run lengths before the current one
  logic read_q = 1'b0;
  logic pgm_q = 1'b0;
  logic supply_q = 1'b0;
  logic rst_q = 1'b1;
  logic [AW-1:0] addr_q = '0;
  logic [4:0] bit_q = '0;
  int unsigned read_high = 0;
  int unsigned pgm_high = 0;
  int unsigned supply_high = 0;
  int unsigned supply_low = 1000;
  int unsigned hold_cycles = 0;
  bit pulse_done = 1'b0;
  bit pgm_seen = 1'b0;
  bit armed = 1'b0;
  logic [AW-1:0] op_addr = '0;
  logic [4:0] op_bit = '0;

  function automatic void fail(string text);
    if (!armed) return;
    errors++;
    $error("fuse model: %s", text);
    obm_tb_pkg::stop_at_error("TEST FAILED: fuse macro timing, stopped at the first error");
  endfunction

  function automatic bit coin();
    coin_state ^= coin_state << 13;
    coin_state ^= coin_state >> 17;
    coin_state ^= coin_state << 5;
    return coin_state[0];
  endfunction

  function void preload(int unsigned word, bit [31:0] value);
    cells[word] = value;
  endfunction

  // A cell stuck at 1 reads 1 whether blown or not
  function bit [31:0] peek(int unsigned word);
    return cells[word] | stuck[word];
  endfunction

  function void set_dead_bit(int unsigned word, int unsigned bitpos);
    dead[word][bitpos] = 1'b1;
  endfunction

  function void set_late_bit(int unsigned word, int unsigned bitpos);
    late[word][bitpos] = 1'b1;
    late_pulses[word*32+bitpos] = 0;
  endfunction

  function void set_stuck_bit(int unsigned word, int unsigned bitpos);
    stuck[word][bitpos] = 1'b1;
  endfunction

  function void clear_faults();
    for (int unsigned w = 0; w < WORDS; w++) begin
      dead[w] = '0;
      late[w] = '0;
      stuck[w] = '0;
    end
    late_pulses.delete();
  endfunction

  function void blank_all();
    for (int unsigned w = 0; w < WORDS; w++) cells[w] = '0;
  endfunction

  // Blow one cell, unless it is faulty
  function automatic void blow(int unsigned word, int unsigned bitpos);
    if (word >= WORDS) begin
      fail($sformatf("pulse at word %0d beyond the array", word));
      return;
    end
    if (dead[word][bitpos]) return;
    if (late[word][bitpos]) begin
      late_pulses[word*32+bitpos]++;
      if (late_pulses[word*32+bitpos] != 2) return;
    end
    cells[word][bitpos] = 1'b1;
  endfunction

  initial begin
    blank_all();
    clear_faults();
  end

  // Read data, valid only in the last cycle of a full-width strobe
  always_comb begin
    rdata_o = 'x;
    if (read_i && read_high + 1 >= t_read && addr_i == addr_q && int'(addr_i) < WORDS)
      rdata_o = cells[addr_i] | stuck[addr_i];
  end

  /* verilator lint_off BLKSEQ */
  // Timing checks on the values of the cycle that ends at this edge
  always @(posedge clk_i) begin
    // Start checking once a reset has cleared the controller
    if (!rst_q) armed = 1'b1;

    // Check the read strobe
    if (read_i && supply_i) fail("read strobe high with the supply on");
    if (read_i && !read_q) begin
      if (addr_i !== addr_q) fail("read address not set one cycle before the strobe");
      if (supply_low < t_gap)
        fail($sformatf("read strobe %0d cycles after the supply fell, gap %0d", supply_low, t_gap));
    end
    if (read_i && read_q && addr_i !== addr_q) fail("read address changed under the strobe");
    if (!read_i && read_q) begin
      reads++;
      if (rst_q && rst_ni && read_high != t_read)
        fail($sformatf("read strobe %0d cycles wide, %0d expected", read_high, t_read));
      if (rst_q && rst_ni && addr_i !== addr_q)
        fail("read address not held one cycle after the strobe");
    end

    // Check the supply and the program strobe
    if (pgm_i && !supply_i) fail("program strobe without the supply");
    if (supply_i && !supply_q) begin
      if (supply_low < t_gap)
        fail($sformatf("supply rose %0d cycles after it fell, gap %0d", supply_low, t_gap));
      if (addr_i !== addr_q || bit_i !== bit_q)
        fail("program address or bit not set one cycle before the supply");
      op_addr = addr_i;
      op_bit = bit_i;
      pulse_done = 1'b0;
      pgm_seen = 1'b0;
    end
    if (supply_i && supply_q && (addr_i !== op_addr || bit_i !== op_bit))
      fail("program address or bit changed under the supply");
    if (pgm_i && !pgm_q) begin
      if (pgm_seen) fail("second program strobe under one supply");
      pgm_seen = 1'b1;
      if (supply_high != t_setup)
        fail($sformatf(
             "program strobe %0d cycles after the supply, %0d expected", supply_high, t_setup));
    end

    // Blow at the end of a full pulse, toss a coin for one that a reset cut short in the
    // cycle the reset fell or the cycle after
    if (!pgm_i && pgm_q) begin
      if (pgm_high == t_pulse) begin
        pulse_done = 1'b1;
        pulses++;
        blow(int'(op_addr), int'(op_bit));
        if (verbose) $display("[%0t] fuse model: pulse word %0d bit %0d", $time, op_addr, op_bit);
      end else if (!rst_q || !rst_ni) begin
        aborted++;
        if (coin()) cells[op_addr][op_bit] = 1'b1;
        if (verbose)
          $display("[%0t] fuse model: aborted pulse word %0d bit %0d", $time, op_addr, op_bit);
      end else begin
        fail($sformatf("program strobe %0d cycles wide, %0d expected", pgm_high, t_pulse));
      end
    end

    // Check the end of the supply
    if (!supply_i && supply_q) begin
      if (rst_q && rst_ni) begin
        if (!pulse_done) fail("supply fell without a completed pulse");
        else if (hold_cycles != t_hold)
          fail($sformatf(
               "supply fell %0d cycles after the program strobe, %0d expected", hold_cycles, t_hold
               ));
        if (addr_i !== op_addr || bit_i !== op_bit)
          fail("program address or bit not held one cycle after the supply");
      end
    end

    // Update the history
    read_high = read_i ? read_high + 1 : 0;
    pgm_high = pgm_i ? pgm_high + 1 : 0;
    supply_high = supply_i ? supply_high + 1 : 0;
    supply_low = supply_i ? 0 : (supply_low < 1000 ? supply_low + 1 : supply_low);
    hold_cycles = supply_i && !pgm_i && pgm_seen ? hold_cycles + 1 : 0;
    read_q = read_i;
    pgm_q = pgm_i;
    supply_q = supply_i;
    rst_q = rst_ni;
    addr_q = addr_i;
    bit_q = bit_i;
  end

  /* verilator lint_on BLKSEQ */
  /* verilator lint_on UNUSEDSIGNAL */
  /* verilator lint_on PROCASSINIT */

endmodule
