// Testbench RAM store, fault models and reference models

package obm_tb_pkg;

  localparam int unsigned TB_MAX_W = 144;
  typedef bit [TB_MAX_W-1:0] word_t;

  `include "obm_tb_misr.svh"
  `include "obm_tb_prng.svh"

  // Fault classes
  typedef enum int {
    F_NONE,
    F_SAF,
    F_TF_UP,
    F_TF_DOWN,
    F_CFST,
    F_CFID,
    F_RDF,
    F_DRDF,
    F_IRF,
    F_RRF,
    F_CFRD,
    F_CFIR,
    F_CFDS,
    F_CFRR
  } fault_kind_e;

  // One fault. The victim cell is (vword, vbit), the aggressor (aword, abit).
  // avalue is the aggressor state (CFst, read coupling), the direction of its
  // transition (CFid, 1 = up) or the value it is read or written with (CFds).
  // vvalue is the value forced into the victim (SAF, CFst, CFid) and sense the
  // victim value that a read fault or a disturb acts on.
  typedef struct {
    fault_kind_e kind;
    int          vword;
    int          vbit;
    int          aword;
    int          abit;
    bit          avalue;
    bit          vvalue;
    bit          sense;
    bit          on_read;
  } fault_t;

  function automatic string fault_name(fault_t f);
    string s;
    case (f.kind)
      F_SAF: s = $sformatf("SAF%0d w%0d b%0d", f.vvalue, f.vword, f.vbit);
      F_TF_UP: s = $sformatf("TFup w%0d b%0d", f.vword, f.vbit);
      F_TF_DOWN: s = $sformatf("TFdown w%0d b%0d", f.vword, f.vbit);
      F_CFST:
      s = $sformatf(
          "CFst <%0d;%0d> a w%0d b%0d v w%0d b%0d",
          f.avalue,
          f.vvalue,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      F_CFID:
      s = $sformatf(
          "CFid <%s;%0d> a w%0d b%0d v w%0d b%0d",
          f.avalue ? "up" : "down",
          f.vvalue,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      F_RDF: s = $sformatf("RDF r%0d w%0d b%0d", f.sense, f.vword, f.vbit);
      F_DRDF: s = $sformatf("DRDF r%0d w%0d b%0d", f.sense, f.vword, f.vbit);
      F_IRF: s = $sformatf("IRF r%0d w%0d b%0d", f.sense, f.vword, f.vbit);
      F_RRF: s = $sformatf("RRF r%0d w%0d b%0d", f.sense, f.vword, f.vbit);
      F_CFRD:
      s = $sformatf(
          "CFrd <%0d;r%0d> a w%0d b%0d v w%0d b%0d",
          f.avalue,
          f.sense,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      F_CFIR:
      s = $sformatf(
          "CFir <%0d;r%0d> a w%0d b%0d v w%0d b%0d",
          f.avalue,
          f.sense,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      F_CFRR:
      s = $sformatf(
          "CFrr <%0d;r%0d> a w%0d b%0d v w%0d b%0d",
          f.avalue,
          f.sense,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      F_CFDS:
      s = $sformatf(
          "CFds <%s%0d;%0d/%0d> a w%0d b%0d v w%0d b%0d",
          f.on_read ? "r" : "w",
          f.avalue,
          f.sense,
          !f.sense,
          f.aword,
          f.abit,
          f.vword,
          f.vbit
      );
      default: s = "none";
    endcase
    return s;
  endfunction

  // Faulty single-port memory, one per array
  class ram_state;
    int unsigned index;
    int unsigned depth;
    int unsigned width;
    string       path;
    word_t       mask;
    word_t       mem           [];
    longint      reads;
    longint      writes;
    longint      held_accesses;
    bit          held;
    fault_t      faults        [$ ];
    bit          log_on;
    int          log_addr      [$ ];
    bit          log_we        [$ ];

    function new(int unsigned index, int unsigned depth, int unsigned width);
      this.index = index;
      this.depth = depth;
      this.width = width;
      reads = 0;
      writes = 0;
      held = 1'b0;
      held_accesses = 0;
      log_on = 1'b0;
      mask = '0;
      for (int b = 0; b < int'(width); b++) mask[b] = 1'b1;
      mem = new[depth];
      foreach (mem[a]) mem[a] = random_word();
    endfunction

    function word_t random_word();
      word_t w;
      for (int b = 0; b < TB_MAX_W; b += 32) w[b+:32] = $urandom;
      return w & mask;
    endfunction

    function ram_state clone();
      ram_state c = new(index, depth, width);
      c.mem = new[depth] (mem);
      c.faults = faults;
      return c;
    endfunction

    // Apply static faults after a change of word a
    function void settle(int a);
      foreach (faults[i]) begin
        fault_t f = faults[i];
        if (f.kind == F_CFST && (f.aword == a || f.vword == a)) begin
          if (mem[f.aword][f.abit] == f.avalue) mem[f.vword][f.vbit] = f.vvalue;
        end
        if (f.kind == F_SAF && f.vword == a) mem[a][f.vbit] = f.vvalue;
      end
    endfunction

    function void inject(fault_t f);
      faults.push_back(f);
      if (f.kind == F_SAF) mem[f.vword][f.vbit] = f.vvalue;
      if (f.kind == F_CFST) settle(f.aword);
    endfunction

    function void clear_faults();
      faults.delete();
    endfunction

    function void write(int a, word_t data);
      word_t old = mem[a];
      word_t next = data & mask;
      writes++;
      if (held) held_accesses++;
      if (log_on) begin
        log_addr.push_back(a);
        log_we.push_back(1'b1);
      end

      // Cell write faults
      foreach (faults[i]) begin
        fault_t f = faults[i];
        if (f.vword == a) begin
          case (f.kind)
            F_TF_UP:   if (!old[f.vbit] && next[f.vbit]) next[f.vbit] = 1'b0;
            F_TF_DOWN: if (old[f.vbit] && !next[f.vbit]) next[f.vbit] = 1'b1;
            default:   ;
          endcase
        end
      end
      mem[a] = next;

      // Coupling from the written word
      foreach (faults[i]) begin
        fault_t f = faults[i];
        if (f.aword != a) continue;
        if (f.kind == F_CFID && old[f.abit] != next[f.abit] && next[f.abit] == f.avalue)
          mem[f.vword][f.vbit] = f.vvalue;
        if (f.kind == F_CFDS && !f.on_read && data[f.abit] == f.avalue &&
            mem[f.vword][f.vbit] == f.sense)
          mem[f.vword][f.vbit] = !f.sense;
      end
      foreach (faults[i]) begin
        if (faults[i].kind inside {F_CFID, F_CFDS}) settle(faults[i].vword);
      end
      settle(a);
    endfunction

    function word_t read(int a);
      word_t value = mem[a];
      word_t out = value;
      reads++;
      if (held) held_accesses++;
      if (log_on) begin
        log_addr.push_back(a);
        log_we.push_back(1'b0);
      end
      foreach (faults[i]) begin
        fault_t f = faults[i];
        bit coupled = (f.aword >= 0) && mem[f.aword][f.abit] == f.avalue;
        if (f.vword == a && value[f.vbit] == f.sense) begin
          case (f.kind)
            F_RDF: begin
              mem[a][f.vbit] = !f.sense;
              out[f.vbit] = !f.sense;
            end
            F_DRDF:  mem[a][f.vbit] = !f.sense;
            F_IRF:   out[f.vbit] = !f.sense;
            F_RRF:   out[f.vbit] = $urandom_range(1, 0);
            F_CFRD:
            if (coupled) begin
              mem[a][f.vbit] = !f.sense;
              out[f.vbit] = !f.sense;
            end
            F_CFIR:  if (coupled) out[f.vbit] = !f.sense;
            F_CFRR:  if (coupled) out[f.vbit] = $urandom_range(1, 0);
            default: ;
          endcase
        end
        if (f.kind == F_CFDS && f.on_read && f.aword == a && value[f.abit] == f.avalue &&
            mem[f.vword][f.vbit] == f.sense)
          mem[f.vword][f.vbit] = !f.sense;
      end
      return out & mask;
    endfunction
  endclass

  // Stop switch, -1 until +stop_on_error is first looked up
  int stop_on_error = -1;

  // End the run at an error under +stop_on_error. The failure line is printed first, so the
  // log ends in the bench's own TEST FAILED line, and an empty one means it is already out.
  function automatic void stop_at_error(string failure = "");
    if (stop_on_error < 0) stop_on_error = $test$plusargs("stop_on_error") ? 1 : 0;
    if (stop_on_error == 0) return;
    if (failure != "") $display("%s", failure);
    $fatal(1, "stopped at the first error (+stop_on_error)");
  endfunction

  // Table of RAM instances by array index
  ram_state rams[int];
  int ram_errors = 0;

  // Take the array index from the last "[n]" of the instance path
  function automatic int path_index(string path);
    int close = -1;
    int open = -1;
    int value = 0;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (close < 0 && path[i] == "]") close = i;
      else if (close >= 0 && path[i] == "[") begin
        open = i;
        break;
      end
    end
    if (open < 0) return -1;
    for (int i = open + 1; i < close; i++) begin
      if (path[i] < "0" || path[i] > "9") return -1;
      value = value * 10 + (path[i] - "0");
    end
    return value;
  endfunction

  function automatic int ram_register(string path, int unsigned depth, int unsigned width);
    int index = path_index(path);
    if (index < 0) index = rams.num();
    if (rams.exists(index)) begin
      $display("TEST FAILED: RAM index %0d registered twice (%s, %s)", index, rams[index].path,
               path);
      ram_errors++;
      stop_at_error();
      index = rams.num() + 1000;
    end
    rams[index] = new(index, depth, width);
    rams[index].path = path;
    return index;
  endfunction

  `include "obm_ref_trsmarch.svh"

  // One mission access
  typedef struct {
    bit    we;
    int    addr;
    word_t data;
  } access_t;

  // Mission master of one array. It decides the request of the next cycle
  // from the outcome of the current one.
  class mission_agent;
    int unsigned index;
    int          depth;
    word_t       mask;

    // Traffic shape
    int          load_pm;
    int          write_pm;
    bit          queuing;
    bit          reroll;
    int          burst_on;
    int          burst_off;
    int          hot_addr;
    int          hot_period;
    int          addr_low;
    int          addr_high;

    // Request on the port
    bit          req;
    access_t     cur;
    int          wait_cycles;
    bit          cur_directed;
    access_t     directed     [$];
    int          phase;

    // Statistics
    longint      accepted;
    longint      refused;
    longint      dropped;
    int          max_wait;
    longint      long_waits;

    function new(int unsigned index, int depth, int unsigned width);
      this.index = index;
      this.depth = depth;
      mask = '0;
      for (int b = 0; b < int'(width); b++) mask[b] = 1'b1;
      idle();
      hot_addr = -1;
    endfunction

    function void idle();
      load_pm = 0;
      write_pm = 0;
      queuing = 1'b1;
      reroll = 1'b0;
      burst_on = 0;
      burst_off = 0;
      hot_period = 0;
      addr_low = 0;
      addr_high = depth - 1;
    endfunction

    function void reads(int load_pm, bit queuing = 1'b1);
      idle();
      this.load_pm = load_pm;
      this.queuing = queuing;
    endfunction

    function void reset_stats();
      accepted = 0;
      refused = 0;
      dropped = 0;
      max_wait = 0;
      long_waits = 0;
    endfunction

    function access_t random_access(int cycle);
      access_t acc;
      if (hot_period > 0 && hot_addr >= 0 && cycle % hot_period == 0) begin
        acc.we   = 1'b1;
        acc.addr = hot_addr;
      end else begin
        acc.we   = ($urandom_range(999, 0) < write_pm);
        acc.addr = $urandom_range(addr_high, addr_low);
      end
      for (int b = 0; b < TB_MAX_W; b += 32) acc.data[b+:32] = $urandom;
      acc.data &= mask;
      return acc;
    endfunction

    // Decide whether a random request is presented this cycle
    function bit roll(int cycle);
      if (hot_period > 0 && hot_addr >= 0 && cycle % hot_period == 0) return 1'b1;
      if (burst_on > 0) begin
        phase = (phase + 1) % (burst_on + burst_off);
        return phase < burst_on;
      end
      return $urandom_range(999, 0) < load_pm;
    endfunction

    // Advance one cycle. was_accepted tells whether the current request was taken.
    function void step(bit was_accepted, int cycle);
      if (req && was_accepted) begin
        accepted++;
        if (wait_cycles > max_wait) max_wait = wait_cycles;
        if (wait_cycles > 1) long_waits++;
        if (cur_directed) void'(directed.pop_front());
        req = 1'b0;
      end else if (req) begin
        refused++;
        wait_cycles++;
        if (cur_directed || queuing) return;
        dropped++;
        req = 1'b0;
        if (!reroll) return;
      end
      wait_cycles  = 0;
      cur_directed = 1'b0;
      if (directed.size() > 0) begin
        cur = directed[0];
        cur_directed = 1'b1;
        req = 1'b1;
      end else if (roll(cycle)) begin
        cur = random_access(cycle);
        req = 1'b1;
      end
    endfunction
  endclass

  `include "obm_ref_sched.svh"

endpackage
