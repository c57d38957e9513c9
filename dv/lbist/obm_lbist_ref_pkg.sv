// Logic BIST reference model

package obm_lbist_ref_pkg;

  // Limits
  localparam int unsigned REF_MAX_W = 128;
  localparam int unsigned REF_MAX_CHAINS = 512;
  localparam int unsigned REF_MAX_INPUTS = 16;
  localparam int unsigned REF_LANES = 64;
  localparam int unsigned REF_SEPARATION = 4096;
  localparam int unsigned REF_MAX_FLOPS = 16384;
  localparam int unsigned REF_MAX_GATES = 32768;
  localparam int unsigned REF_MAX_PINS = 65536;

  typedef bit [REF_MAX_W-1:0] obl_vec_t;
  typedef bit [REF_MAX_CHAINS-1:0] obl_chains_t;
  typedef bit [REF_MAX_INPUTS-1:0] obl_chan_t;
  typedef longint unsigned obl_lanes_t;

  // Session results
  localparam int unsigned RES_NONE = 0;
  localparam int unsigned RES_PASSED = 1;
  localparam int unsigned RES_FAILED = 2;
  localparam int unsigned RES_ABORTED = 3;
  localparam int unsigned RES_CONFIG_ERROR = 4;
  localparam int unsigned RES_ACK_TIMEOUT = 5;
  localparam int unsigned RES_ACK_LOST = 6;
  localparam int unsigned RES_STREAM_ERROR = 7;

  // Register offsets
  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_CAPS0 = 'h004;
  localparam int unsigned REG_CAPS1 = 'h008;
  localparam int unsigned REG_CTRL = 'h00C;
  localparam int unsigned REG_STATUS = 'h010;
  localparam int unsigned REG_CFG = 'h014;
  localparam int unsigned REG_SHIFT_LEN = 'h018;
  localparam int unsigned REG_PATTERNS = 'h01C;
  localparam int unsigned REG_INTERVAL = 'h020;
  localparam int unsigned REG_TIMING = 'h024;
  localparam int unsigned REG_STREAM_TIMEOUT = 'h028;
  localparam int unsigned REG_IRQ_STATUS = 'h02C;
  localparam int unsigned REG_IRQ_ENABLE = 'h030;
  localparam int unsigned REG_APPLIED = 'h034;
  localparam int unsigned REG_CYCLES = 'h038;
  localparam int unsigned REG_CHECKPOINTS = 'h03C;
  localparam int unsigned REG_SESSIONS = 'h040;
  localparam int unsigned REG_FAILS = 'h044;
  localparam int unsigned REG_ABORTS = 'h048;
  localparam int unsigned REG_SEED = 'h050;
  localparam int unsigned REG_FAIL_SIG = 'h060;
  localparam int unsigned REG_MASK = 'h080;
  localparam int unsigned REG_EXP_SIG = 'h100;

  // Header marker of a pattern record
  localparam bit [7:0] REF_MARKER = 8'hB1;

  // Session configuration, the registers CFG to STREAM_TIMEOUT and SEED
  typedef struct {
    bit          mode;
    bit          stop_on_fail;
    int unsigned capture;
    int unsigned dead_pre;
    int unsigned dead_post;
    int unsigned shift_div;
    int unsigned init_steps;
    int unsigned shift_len;
    int unsigned patterns;
    int unsigned interval;
    int unsigned settle;
    int unsigned reset_cycles;
    int unsigned ack_timeout;
    int unsigned stream_timeout;
    obl_vec_t    seed;
  } obl_session_t;

  // What a session leaves in the registers
  typedef struct {
    int unsigned result;
    longint      cycles;
    int unsigned applied;
    int unsigned compared;
    int unsigned failed;
    int unsigned first;
    obl_vec_t    fail_sig;
  } obl_outcome_t;

  // CFG register word of a session
  function automatic bit [31:0] cfg_word(obl_session_t s);
    bit [31:0] w = '0;
    w[0] = s.mode;
    w[1] = s.stop_on_fail;
    w[6:4] = 3'(s.capture);
    w[11:8] = 4'(s.dead_pre);
    w[15:12] = 4'(s.dead_post);
    w[20:16] = 5'(s.shift_div);
    w[27:24] = 4'(s.init_steps);
    return w;
  endfunction

  function automatic bit [31:0] timing_word(obl_session_t s);
    return {16'(s.ack_timeout), 8'(s.reset_cycles), 8'(s.settle)};
  endfunction

  // Core netlist build options
  typedef struct {
    int unsigned seed;
    int unsigned num_chains;
    int unsigned min_len;
    int unsigned max_len;
    int unsigned wide_cones;
    int unsigned unknown_sources;
    int unsigned se_delay;
    bit          seeded_reset;
  } obl_core_cfg_t;

  typedef enum int {
    GATE_AND,
    GATE_OR,
    GATE_XOR,
    GATE_NOT
  } obl_gate_e;

  // Stuck-at fault, pin 0 the gate output and pin i the gate's input i - 1, gate -1 for none
  typedef struct {
    int          gate;
    int unsigned pin;
    bit          value;
  } obl_fault_t;

  localparam obl_fault_t NO_FAULT = '{gate: -1, pin: 0, value: 1'b0};

  // Reset values of CFG to STREAM_TIMEOUT
  function automatic obl_session_t default_session();
    obl_session_t s;
    s.mode = 1'b0;
    s.stop_on_fail = 1'b0;
    s.capture = 1;
    s.dead_pre = 2;
    s.dead_post = 2;
    s.shift_div = 1;
    s.init_steps = 0;
    s.shift_len = 64;
    s.patterns = 256;
    s.interval = 64;
    s.settle = 8;
    s.reset_cycles = 8;
    s.ack_timeout = 1024;
    s.stream_timeout = 1024;
    s.seed = 128'h9E3779B97F4A7C15F39CC0605CEDC835;
    return s;
  endfunction

  function automatic obl_core_cfg_t default_core(int unsigned num_chains, int unsigned max_len);
    obl_core_cfg_t c;
    c.seed = 1;
    c.num_chains = num_chains;
    c.min_len = max_len > 1 ? max_len / 2 : 1;
    c.max_len = max_len;
    c.wide_cones = num_chains / 8 + 1;
    c.unknown_sources = 0;
    c.se_delay = 2;
    c.seeded_reset = 1'b0;
    return c;
  endfunction

  // Characteristic polynomial of a ring or MISR width, x^W left out
  function automatic obl_vec_t poly(int unsigned width);
    obl_vec_t p = '0;
    case (width)
      32: begin
        p[7] = 1'b1;
        p[6] = 1'b1;
        p[2] = 1'b1;
      end
      64: begin
        p[4] = 1'b1;
        p[3] = 1'b1;
        p[1] = 1'b1;
      end
      96: begin
        p[10] = 1'b1;
        p[9] = 1'b1;
        p[6] = 1'b1;
      end
      default: begin
        p[7] = 1'b1;
        p[2] = 1'b1;
        p[1] = 1'b1;
      end
    endcase
    p[0] = 1'b1;
    return p;
  endfunction

  function automatic obl_vec_t width_mask(int unsigned width);
    return width >= REF_MAX_W ? '1 : (obl_vec_t'(1) << width) - 1;
  endfunction

  function automatic int unsigned injector(int unsigned width, int unsigned inputs, int unsigned j);
    return (j * width) / inputs;
  endfunction

  // One Galois step of the ring, then the channel bits
  function automatic obl_vec_t ring_step(int unsigned width, int unsigned inputs, obl_vec_t r,
                                         obl_chan_t bits);
    obl_vec_t next;
    bit top = r[width-1];
    next = (r << 1) & width_mask(width);
    if (top) next ^= poly(width);
    for (int unsigned j = 0; j < inputs; j++)
      if (bits[j]) next[injector(width, inputs, j)] ^= 1'b1;
    return next;
  endfunction

  function automatic obl_vec_t misr_step(int unsigned width, obl_vec_t m, obl_vec_t d);
    obl_vec_t next;
    bit top = m[width-1];
    next = (m << 1) & width_mask(width);
    if (top) next ^= poly(width);
    return next ^ (d & width_mask(width));
  endfunction

  // Phase-shifter taps, drawn once per width and kept
  class obl_taps;
    static int unsigned taps[4][$];
    static bit [31:0] state[4];
    static bit started[4];
    static bit accepted[4][obl_vec_t];
    static int unsigned dropped[4];

    static function int unsigned code(int unsigned width);
      return width / 32 - 1;
    endfunction

    static function bit [31:0] xorshift(bit [31:0] s);
      s ^= s << 13;
      s ^= s >> 17;
      s ^= s << 5;
      return s;
    endfunction

    // Row-vector ring step and its inverse
    static function obl_vec_t row_step(int unsigned width, obl_vec_t v);
      obl_vec_t next = v >> 1;
      next[width-1] = ^(v & poly(width));
      return next;
    endfunction

    static function obl_vec_t row_back(int unsigned width, obl_vec_t v);
      obl_vec_t prev = (v << 1) & width_mask(width);
      obl_vec_t p = poly(width);
      p[0] = 1'b0;
      prev[0] = v[width-1] ^ (^(prev & p));
      return prev;
    endfunction

    // A candidate clashes when its sequence is an earlier one's shifted by under 4,096 steps
    static function bit clashes(int unsigned width, obl_vec_t v);
      int unsigned w = code(width);
      obl_vec_t ahead = v;
      obl_vec_t back = v;
      if (accepted[w].exists(v)) return 1'b1;
      for (int unsigned k = 1; k < REF_SEPARATION; k++) begin
        ahead = row_step(width, ahead);
        back = row_back(width, back);
        if (accepted[w].exists(ahead) || accepted[w].exists(back)) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Draw taps until the table covers a chain
    static function void extend(int unsigned width, int unsigned chains);
      int unsigned w = code(width);
      if (!started[w]) begin
        state[w] = 32'h9E3779B9 ^ width;
        started[w] = 1'b1;
      end
      while (taps[w].size() < 3 * chains) begin
        int unsigned triple[$];
        obl_vec_t v = '0;
        while (triple.size() < 3) begin
          int unsigned value;
          bit seen = 1'b0;
          state[w] = xorshift(state[w]);
          value = state[w] % width;
          foreach (triple[i]) if (triple[i] == value) seen = 1'b1;
          if (!seen) triple.push_back(value);
        end
        foreach (triple[i]) v[triple[i]] = 1'b1;
        if (clashes(width, v)) begin
          dropped[w]++;
          continue;
        end
        accepted[w][v] = 1'b1;
        foreach (triple[i]) taps[w].push_back(triple[i]);
      end
    endfunction

    static function int unsigned get(int unsigned width, int unsigned chain, int unsigned k);
      int unsigned w = code(width);
      if (taps[w].size() <= 3 * chain + k) extend(width, chain + 1);
      return taps[w][3*chain+k];
    endfunction
  endclass

  // Small seeded generator, xorshift64*
  class obl_rng;
    bit [63:0] s;

    function new(longint unsigned seed);
      s = seed ^ 64'h9E3779B97F4A7C15;
      if (s == 0) s = 64'h1;
      void'(next());
    endfunction

    function bit [31:0] next();
      bit [63:0] product;
      s ^= s >> 12;
      s ^= s << 25;
      s ^= s >> 27;
      product = s * 64'h2545F4914F6CDD1D;
      return product[63:32];
    endfunction

    function int unsigned below(int unsigned n);
      return n == 0 ? 0 : next() % n;
    endfunction

    function bit coin();
      return next() >= 32'h8000_0000;
    endfunction

    function obl_lanes_t lanes();
      return {next(), next()};
    endfunction
  endclass

  // Core under test with scan chains, capture gates, unknown sources and one stuck-at fault
  class obl_core_netlist;
    obl_core_cfg_t cfg;
    int unsigned   num_chains;
    int unsigned   num_flops;
    int unsigned   max_len;

    // Flops, chain c position p is flop chain_base[c] + p
    int unsigned   chain_len     [$];
    int unsigned   chain_base    [$];
    int unsigned   flop_chain    [$];
    int unsigned   flop_pos      [$];
    bit            reset_value   [$];
    bit            unknown       [$];
    int unsigned   se_delay      [$];
    int unsigned   flop_d        [$];

    // Gates, net n < num_flops is a flop and net num_flops + g is gate g
    int unsigned   num_gates;
    obl_gate_e     gate_type     [$];
    int unsigned   gate_first    [$];
    int unsigned   gate_inputs   [$];
    int unsigned   pin_net       [$];

    // Fixed-size copies for the capture loop, which runs far faster on them than on queues
    int unsigned   fast_type     [REF_MAX_GATES];
    int unsigned   fast_first    [REF_MAX_GATES];
    int unsigned   fast_count    [REF_MAX_GATES];
    int unsigned   fast_pin      [REF_MAX_PINS];
    int unsigned   fast_d        [REF_MAX_FLOPS];
    bit            fast_unknown  [REF_MAX_FLOPS];

    // Lanes of every net, and the flop values before and after a pulse
    obl_lanes_t    net_v         [REF_MAX_FLOPS+REF_MAX_GATES];
    obl_lanes_t    net_x         [REF_MAX_FLOPS+REF_MAX_GATES];
    obl_lanes_t    cur_v         [REF_MAX_FLOPS];
    obl_lanes_t    cur_x         [REF_MAX_FLOPS];
    obl_lanes_t    nxt_v         [REF_MAX_FLOPS];
    obl_lanes_t    nxt_x         [REF_MAX_FLOPS];

    obl_rng        rng;

    function new(obl_core_cfg_t c);
      build(c);
    endfunction

    function int unsigned flop(int unsigned chain, int unsigned pos);
      return chain_base[chain] + pos;
    endfunction

    function int unsigned gate_net(int unsigned g);
      return num_flops + g;
    endfunction

    function int unsigned add_gate(obl_gate_e kind, int unsigned ins[$]);
      gate_type.push_back(kind);
      gate_first.push_back(pin_net.size());
      gate_inputs.push_back(ins.size());
      foreach (ins[i]) pin_net.push_back(ins[i]);
      num_gates++;
      return gate_net(num_gates - 1);
    endfunction

    function obl_gate_e any_kind();
      case (rng.below(3))
        0: return GATE_AND;
        1: return GATE_OR;
        default: return GATE_XOR;
      endcase
    endfunction

    // Distinct flops other than one
    function void pick_flops(int unsigned count, int unsigned self, ref int unsigned ins[$]);
      ins.delete();
      while (ins.size() < count && ins.size() + 1 < num_flops) begin
        int unsigned f = rng.below(num_flops);
        bit seen = f == self;
        foreach (ins[i]) if (ins[i] == f) seen = 1'b1;
        if (!seen) ins.push_back(f);
      end
      if (ins.size() == 0) ins.push_back(self);
    endfunction

    // Wide AND of 8 to 16 flops as a tree of four-input gates
    function int unsigned wide_and(int unsigned self);
      int unsigned ins[$];
      int unsigned level[$];
      pick_flops(8 + rng.below(9), self, ins);
      for (int unsigned i = 0; i < ins.size(); i += 4) begin
        int unsigned group[$];
        for (int unsigned j = i; j < i + 4 && j < ins.size(); j++) group.push_back(ins[j]);
        level.push_back(add_gate(GATE_AND, group));
      end
      return add_gate(GATE_AND, level);
    endfunction

    // Capture logic of one flop
    function int unsigned flop_logic(int unsigned self, bit wide);
      int unsigned ins[$];
      int unsigned out;
      int unsigned shape = rng.below(16);
      if (wide) begin
        int unsigned cone = wide_and(self);
        pick_flops(1, self, ins);
        return add_gate(rng.coin() ? GATE_XOR : GATE_OR, '{cone, ins[0]});
      end
      if (shape >= 13 && num_gates == 0) shape = 0;
      if (shape < 5) begin
        pick_flops(2, self, ins);
        out = add_gate(any_kind(), ins);
      end else if (shape < 8) begin
        pick_flops(3, self, ins);
        out = add_gate(any_kind(), ins);
      end else if (shape < 10) begin
        pick_flops(1, self, ins);
        out = add_gate(GATE_NOT, ins);
      end else if (shape < 13) begin
        int unsigned inner;
        pick_flops(3, self, ins);
        inner = add_gate(any_kind(), '{ins[0], ins[1]});
        out = add_gate(any_kind(), '{inner, ins[2]});
      end else begin
        int unsigned shared = gate_net(rng.below(num_gates));
        pick_flops(1, self, ins);
        out = add_gate(any_kind(), '{shared, ins[0]});
      end
      if (rng.below(8) == 0) out = add_gate(GATE_NOT, '{out});
      return out;
    endfunction

    function void build(obl_core_cfg_t c);
      bit wide[$];
      int unsigned wide_left;
      cfg = c;
      rng = new(c.seed);
      num_chains = c.num_chains;
      max_len = c.max_len;
      num_flops = 0;
      num_gates = 0;
      chain_len.delete();
      chain_base.delete();
      flop_chain.delete();
      flop_pos.delete();
      reset_value.delete();
      unknown.delete();
      se_delay.delete();
      flop_d.delete();
      gate_type.delete();
      gate_first.delete();
      gate_inputs.delete();
      pin_net.delete();

      // Chain lengths, chain 0 the longest
      for (int unsigned ch = 0; ch < num_chains; ch++) begin
        int unsigned len = ch == 0 ? c.max_len : c.min_len + rng.below(c.max_len - c.min_len + 1);
        chain_len.push_back(len);
        chain_base.push_back(num_flops);
        for (int unsigned p = 0; p < len; p++) begin
          flop_chain.push_back(ch);
          flop_pos.push_back(p);
          reset_value.push_back(c.seeded_reset ? rng.coin() : 1'b0);
          se_delay.push_back(rng.below(c.se_delay + 1));
          unknown.push_back(1'b0);
          flop_d.push_back(0);
          wide.push_back(1'b0);
        end
        num_flops += len;
      end

      // The far end of chain 0 sees scan enable latest
      se_delay[flop(0, c.max_len - 1)] = c.se_delay;

      // Unknown sources on chains of their own while there are chains left
      for (int unsigned u = 0; u < c.unknown_sources; u++) begin
        int unsigned ch = (u < num_chains) ? (u * 7 + 3) % num_chains : rng.below(num_chains);
        int unsigned f = flop(ch, rng.below(chain_len[ch]));
        unknown[f] = 1'b1;
      end

      // Wide cones on flops drawn at random
      wide_left = c.wide_cones;
      while (wide_left > 0 && wide_left <= num_flops) begin
        int unsigned f = rng.below(num_flops);
        if (wide[f] || unknown[f]) continue;
        wide[f] = 1'b1;
        wide_left--;
      end

      for (int unsigned f = 0; f < num_flops; f++)
        if (!unknown[f]) flop_d[f] = flop_logic(f, wide[f]);
      compile();
    endfunction

    // Place an unknown source on a chosen flop after the build
    function void add_unknown(int unsigned chain, int unsigned pos);
      unknown[flop(chain, pos)] = 1'b1;
      compile();
    endfunction

    function void compile();
      if (num_flops > REF_MAX_FLOPS || num_gates > REF_MAX_GATES || pin_net.size() > REF_MAX_PINS)
        $fatal(1, "core netlist: %0d flops, %0d gates, %0d pins, at most %0d, %0d and %0d",
               num_flops, num_gates, pin_net.size(), REF_MAX_FLOPS, REF_MAX_GATES, REF_MAX_PINS);
      for (int unsigned g = 0; g < num_gates; g++) begin
        fast_type[g] = gate_type[g];
        fast_first[g] = gate_first[g];
        fast_count[g] = gate_inputs[g];
      end
      foreach (pin_net[i]) fast_pin[i] = pin_net[i];
      for (int unsigned f = 0; f < num_flops; f++) begin
        fast_d[f] = flop_d[f];
        fast_unknown[f] = unknown[f];
      end
    endfunction

    // Fault list with two faults per gate pin, index 2 x site + value
    function int unsigned num_faults();
      return 2 * (num_gates + pin_net.size());
    endfunction

    function obl_fault_t fault_at(int unsigned index);
      obl_fault_t f;
      int unsigned site = index / 2;
      int unsigned lo = 0;
      int unsigned hi = num_gates;
      f.value = index[0];

      // Site s is gate g's output or pin, with gate g's sites from gate_first[g] + g
      while (hi - lo > 1) begin
        int unsigned mid = (lo + hi) / 2;
        if (gate_first[mid] + mid <= site) lo = mid;
        else hi = mid;
      end
      f.gate = int'(lo);
      f.pin = site - (gate_first[lo] + lo);
      return f;
    endfunction

    function string fault_name(obl_fault_t f);
      string kind;
      if (f.gate < 0) return "none";
      case (gate_type[f.gate])
        GATE_AND: kind = "and";
        GATE_OR: kind = "or";
        GATE_XOR: kind = "xor";
        default: kind = "not";
      endcase
      if (f.pin == 0) return $sformatf("g%0d(%s).out/sa%0d", f.gate, kind, f.value);
      return $sformatf("g%0d(%s).in%0d/sa%0d", f.gate, kind, f.pin - 1, f.value);
    endfunction

    // One capture pulse on every lane, cur to nxt, unknown sources come out unknown
    function void capture(obl_fault_t f);
      obl_lanes_t stuck = f.value ? '1 : '0;
      for (int unsigned n = 0; n < num_flops; n++) begin
        net_v[n] = cur_v[n];
        net_x[n] = cur_x[n];
      end
      for (int unsigned g = 0; g < num_gates; g++) begin
        obl_lanes_t all_one = '1;
        obl_lanes_t some_zero = '0;
        obl_lanes_t some_one = '0;
        obl_lanes_t all_zero = '1;
        obl_lanes_t parity = '0;
        obl_lanes_t any_x = '0;
        obl_lanes_t out_v;
        obl_lanes_t out_x;
        bit faulty = int'(g) == f.gate;
        int unsigned first = fast_first[g];
        for (int unsigned i = 0; i < fast_count[g]; i++) begin
          int unsigned n = fast_pin[first+i];
          obl_lanes_t v = net_v[n];
          obl_lanes_t x = net_x[n];
          if (faulty && f.pin == i + 1) begin
            v = stuck;
            x = '0;
          end
          all_one &= v & ~x;
          some_zero |= ~v & ~x;
          some_one |= v & ~x;
          all_zero &= ~v & ~x;
          parity ^= v;
          any_x |= x;
        end
        case (fast_type[g])
          GATE_AND: begin
            out_v = all_one;
            out_x = ~all_one & ~some_zero;
          end
          GATE_OR: begin
            out_v = some_one;
            out_x = ~some_one & ~all_zero;
          end
          GATE_XOR: begin
            out_x = any_x;
            out_v = parity & ~any_x;
          end
          default: begin
            out_x = any_x;
            out_v = ~parity & ~any_x;
          end
        endcase
        if (faulty && f.pin == 0) begin
          out_v = stuck;
          out_x = '0;
        end
        net_v[num_flops+g] = out_v;
        net_x[num_flops+g] = out_x;
      end
      for (int unsigned n = 0; n < num_flops; n++) begin
        if (fast_unknown[n]) begin
          nxt_v[n] = '0;
          nxt_x[n] = '1;
        end else begin
          nxt_v[n] = net_v[fast_d[n]];
          nxt_x[n] = net_x[fast_d[n]];
        end
      end
    endfunction

    // Flops that an unknown source reaches within some pulses
    function void reached(int unsigned pulses, ref bit flops[]);
      bit net_taint[];
      flops = new[num_flops];
      net_taint = new[num_flops + num_gates];
      foreach (flops[n]) flops[n] = unknown[n];
      for (int unsigned step = 0; step < pulses; step++) begin
        for (int unsigned n = 0; n < num_flops; n++) net_taint[n] = flops[n];
        for (int unsigned g = 0; g < num_gates; g++) begin
          bit t = 1'b0;
          for (int unsigned i = 0; i < gate_inputs[g]; i++)
            t |= net_taint[pin_net[gate_first[g]+i]];
          net_taint[num_flops+g] = t;
        end
        for (int unsigned n = 0; n < num_flops; n++)
          if (!unknown[n] && net_taint[flop_d[n]]) flops[n] = 1'b1;
      end
    endfunction

    // Chains the mask rule must cover at a number of capture pulses
    function void rule_chains(int unsigned capture, ref bit chains[]);
      bit flops[];
      reached(capture > 0 ? capture - 1 : 0, flops);
      chains = new[num_chains];
      foreach (flops[n]) if (flops[n]) chains[flop_chain[n]] = 1'b1;
    endfunction

    // Flops whose captured value depends on a gate, through the rest of the logic
    function void observers(int unsigned gate, ref int unsigned flops[$]);
      bit net_hit[];
      net_hit = new[num_flops + num_gates];
      net_hit[num_flops+gate] = 1'b1;
      for (int unsigned g = gate + 1; g < num_gates; g++)
        for (int unsigned i = 0; i < gate_inputs[g]; i++)
          if (net_hit[pin_net[gate_first[g]+i]]) net_hit[num_flops+g] = 1'b1;
      flops.delete();
      for (int unsigned n = 0; n < num_flops; n++)
        if (!unknown[n] && net_hit[flop_d[n]]) flops.push_back(n);
    endfunction

    // Flops that feed a flop's capture logic
    function void support(int unsigned flop_index, ref int unsigned flops[$]);
      bit net_need[];
      net_need = new[num_flops + num_gates];
      flops.delete();
      if (unknown[flop_index]) return;
      net_need[flop_d[flop_index]] = 1'b1;
      for (int g = int'(num_gates) - 1; g >= 0; g--)
        if (net_need[num_flops+g])
          for (int unsigned i = 0; i < gate_inputs[g]; i++) net_need[pin_net[gate_first[g]+i]] = 1'b1;
      for (int unsigned n = 0; n < num_flops; n++) if (net_need[n]) flops.push_back(n);
    endfunction
  endclass

  // Transaction-level model of one build and one session
  class obl_ref_model;
    int unsigned     num_chains;
    int unsigned     ring_w;
    int unsigned     misr_w;
    int unsigned     num_inputs;
    int unsigned     num_sigs;

    obl_session_t    cfg;
    bit              static_mask    [];

    // Deterministic records, the channel bits of every step and an optional mask
    obl_chan_t       chan           [][];
    bit              rec_has_mask   [];
    bit              rec_mask       [][];

    // Stimulus of every load shift, the chain inputs of pattern k shift n
    obl_chains_t     stim           [][];

    // Taps of every chain, and the loads of every block of 64 patterns
    int unsigned     tap_table      [REF_MAX_CHAINS][3];
    obl_lanes_t      load_v         [][];

    // Captured flops per block of 64 patterns, golden run
    obl_lanes_t      cap_v          [][];
    obl_lanes_t      cap_x          [][];

    // Checkpoint signatures of the golden run, and whether an unknown bit reached them
    obl_vec_t        sig            [];
    bit              sig_unknown    [];

    obl_core_netlist net;

    function new(int unsigned num_chains = 64, int unsigned ring_w = 64, int unsigned misr_w = 64,
                 int unsigned num_inputs = 8, int unsigned num_sigs = 8);
      this.num_chains = num_chains;
      this.ring_w = ring_w;
      this.misr_w = misr_w;
      this.num_inputs = num_inputs;
      this.num_sigs = num_sigs;
      cfg = default_session();
      static_mask = new[num_chains];
      for (int unsigned c = 0; c < num_chains; c++)
        for (int unsigned k = 0; k < 3; k++) tap_table[c][k] = obl_taps::get(ring_w, c, k);
    endfunction

    // Tables of the build
    function int unsigned tap(int unsigned chain, int unsigned k);
      return tap_table[chain][k];
    endfunction

    function bit ps(int unsigned chain, obl_vec_t r);
      return r[tap_table[chain][0]] ^ r[tap_table[chain][1]] ^ r[tap_table[chain][2]];
    endfunction

    function obl_chains_t ps_all(obl_vec_t r);
      obl_chains_t out = '0;
      for (int unsigned c = 0; c < num_chains; c++) out[c] = ps(c, r);
      return out;
    endfunction

    function obl_vec_t step(obl_vec_t r, obl_chan_t bits);
      return ring_step(ring_w, num_inputs, r, bits);
    endfunction

    function int unsigned mask_words();
      return (num_chains + 31) / 32;
    endfunction

    function int unsigned data_words();
      return ((cfg.init_steps + cfg.shift_len) * num_inputs + 31) / 32;
    endfunction

    function int unsigned record_words(bit with_mask);
      return 1 + (with_mask ? mask_words() : 0) + data_words();
    endfunction

    function int unsigned checkpoints();
      return (cfg.patterns + cfg.interval - 1) / cfg.interval;
    endfunction

    function int unsigned steps();
      return cfg.init_steps + cfg.shift_len;
    endfunction

    // Session set-up
    function void set_session(obl_session_t s);
      cfg = s;
      chan = new[0];
      rec_has_mask = new[0];
      rec_mask = new[0];
    endfunction

    function void set_static_mask(bit mask[]);
      for (int unsigned c = 0; c < num_chains; c++) static_mask[c] = c < mask.size() ? mask[c] : 1'b0;
    endfunction

    function void clear_static_mask();
      foreach (static_mask[c]) static_mask[c] = 1'b0;
    endfunction

    // Deterministic record of one pattern, steps init first
    function void set_record(int unsigned k, obl_chan_t bits[], bit has_mask, bit mask[]);
      if (chan.size() != cfg.patterns) begin
        chan = new[cfg.patterns];
        rec_has_mask = new[cfg.patterns];
        rec_mask = new[cfg.patterns];
      end
      chan[k] = new[steps()];
      foreach (chan[k][s]) chan[k][s] = s < bits.size() ? bits[s] : '0;
      rec_has_mask[k] = has_mask;
      rec_mask[k] = new[num_chains];
      if (has_mask) foreach (rec_mask[k][c]) rec_mask[k][c] = c < mask.size() ? mask[c] : 1'b0;
    endfunction

    function bit masked(int unsigned k, int unsigned chain);
      if (cfg.mode && k < rec_has_mask.size() && rec_has_mask[k]) return rec_mask[k][chain];
      return static_mask[chain];
    endfunction

    // Stream words of one record
    function void record(int unsigned k, ref logic [31:0] words[$]);
      int unsigned total = steps() * num_inputs;
      logic [31:0] word;
      words.delete();
      words.push_back({REF_MARKER, 7'd0, rec_has_mask[k], k[15:0]});
      if (rec_has_mask[k])
        for (int unsigned w = 0; w < mask_words(); w++) begin
          word = '0;
          for (int unsigned b = 0; b < 32; b++)
            if (32 * w + b < num_chains) word[b] = rec_mask[k][32*w+b];
          words.push_back(word);
        end
      for (int unsigned w = 0; w < data_words(); w++) begin
        word = '0;
        for (int unsigned b = 0; b < 32; b++) begin
          int unsigned n = 32 * w + b;
          if (n < total) word[b] = chan[k][n/num_inputs][n%num_inputs];
        end
        words.push_back(word);
      end
    endfunction

    // Chain inputs of every load shift
    function void make_stimulus();
      obl_vec_t r;
      stim = new[cfg.patterns];
      r = cfg.seed & width_mask(ring_w);
      for (int unsigned k = 0; k < cfg.patterns; k++) begin
        stim[k] = new[cfg.shift_len];
        if (cfg.mode) begin
          r = '0;
          for (int unsigned s = 0; s < steps(); s++) begin
            if (s >= cfg.init_steps) stim[k][s-cfg.init_steps] = ps_all(r);
            r = step(r, chan[k][s]);
          end
        end else begin
          for (int unsigned n = 0; n < cfg.shift_len; n++) begin
            stim[k][n] = ps_all(r);
            r = step(r, '0);
          end
        end
      end
    endfunction

    // Chain c position p after the load of pattern k
    function bit load_bit(int unsigned k, int unsigned chain, int unsigned pos);
      return stim[k][cfg.shift_len-1-pos][chain];
    endfunction

    // Loads of every block of 64 patterns, lane l is pattern 64 b + l
    function void make_loads();
      int unsigned blocks = (cfg.patterns + REF_LANES - 1) / REF_LANES;
      load_v = new[blocks];
      for (int unsigned b = 0; b < blocks; b++) begin
        load_v[b] = new[net.num_flops];
        for (int unsigned n = 0; n < net.num_flops; n++) begin
          obl_lanes_t v = '0;
          int unsigned c = net.flop_chain[n];
          int unsigned shift = cfg.shift_len - 1 - net.flop_pos[n];
          for (int unsigned lane = 0; lane < REF_LANES; lane++) begin
            int unsigned k = b * REF_LANES + lane;
            if (k < cfg.patterns) v[lane] = stim[k][shift][c];
          end
          load_v[b][n] = v;
        end
      end
    endfunction

    // Captures of every pattern, 64 patterns per block
    function void run_captures(obl_fault_t f, ref obl_lanes_t out_v[][], ref obl_lanes_t out_x[][]);
      int unsigned blocks = load_v.size();
      out_v = new[blocks];
      out_x = new[blocks];
      for (int unsigned b = 0; b < blocks; b++) begin
        capture_block(b, f);
        out_v[b] = new[net.num_flops];
        out_x[b] = new[net.num_flops];
        for (int unsigned n = 0; n < net.num_flops; n++) begin
          out_v[b][n] = net.cur_v[n];
          out_x[b][n] = net.cur_x[n];
        end
      end
    endfunction

    // Every capture pulse of one block, the result left in the netlist's cur lanes
    function void capture_block(int unsigned b, obl_fault_t f);
      for (int unsigned n = 0; n < net.num_flops; n++) begin
        net.cur_v[n] = load_v[b][n];
        net.cur_x[n] = '0;
      end
      for (int unsigned pulse = 0; pulse < cfg.capture; pulse++) begin
        net.capture(f);
        for (int unsigned n = 0; n < net.num_flops; n++) begin
          net.cur_v[n] = net.nxt_v[n];
          net.cur_x[n] = net.nxt_x[n];
        end
      end
    endfunction

    // Signatures from captured values, unknown flags where an unknown bit entered the MISR
    function void signatures(ref obl_lanes_t v[][], ref obl_lanes_t x[][], ref obl_vec_t sigs[],
                             ref bit unknown[]);
      obl_vec_t m = '0;
      bit m_unknown = 1'b0;
      int unsigned j = 0;
      sigs = new[checkpoints()];
      unknown = new[checkpoints()];
      for (int unsigned k = 0; k < cfg.patterns; k++) begin
        int unsigned b = k / REF_LANES;
        int unsigned lane = k % REF_LANES;
        for (int unsigned n = 0; n < cfg.shift_len; n++) begin
          obl_vec_t d = '0;
          for (int unsigned c = 0; c < num_chains; c++) begin
            int unsigned len = net.chain_len[c];
            bit out;
            if (masked(k, c)) continue;
            if (n < len) begin
              int unsigned f = net.flop(c, len - 1 - n);
              out = v[b][f][lane];
              if (x[b][f][lane]) m_unknown = 1'b1;
            end else begin
              out = k + 1 < cfg.patterns ? stim[k+1][n-len][c] : 1'b0;
            end
            d[c%misr_w] ^= out;
          end
          m = misr_step(misr_w, m, d);
        end
        if (k + 1 == cfg.patterns || (k + 1) % cfg.interval == 0) begin
          sigs[j] = m;
          unknown[j] = m_unknown;
          m = '0;
          m_unknown = 1'b0;
          j++;
        end
      end
    endfunction

    // Golden session on a netlist
    function void run(obl_core_netlist n);
      net = n;
      make_stimulus();
      make_loads();
      run_captures(NO_FAULT, cap_v, cap_x);
      signatures(cap_v, cap_x, sig, sig_unknown);
    endfunction

    // MISR difference a fault makes at every checkpoint, after run. The MISR is linear, so only
    // the captured bits that differ from the golden run are compacted.
    function void fault_diff(obl_fault_t f, ref obl_vec_t diff[]);
      int unsigned hit_flop[$];
      obl_lanes_t hit_lanes[$];
      int unsigned hit_first[];
      int unsigned blocks = load_v.size();
      obl_vec_t dvec[];
      obl_vec_t m;
      int unsigned k = 0;
      diff = new[checkpoints()];
      hit_first = new[blocks + 1];

      // Differing captured bits of every block
      for (int unsigned b = 0; b < blocks; b++) begin
        hit_first[b] = hit_flop.size();
        capture_block(b, f);
        for (int unsigned n = 0; n < net.num_flops; n++) begin
          obl_lanes_t d = (net.cur_v[n] ^ cap_v[b][n]) & ~net.cur_x[n] & ~cap_x[b][n];
          if (d != 0) begin
            hit_flop.push_back(n);
            hit_lanes.push_back(d);
          end
        end
      end
      hit_first[blocks] = hit_flop.size();
      if (hit_flop.size() == 0) return;

      // Compact the differences checkpoint by checkpoint
      dvec = new[cfg.shift_len];
      for (int unsigned j = 0; j < checkpoints(); j++) begin
        int unsigned last = (j + 1) * cfg.interval;
        if (last > cfg.patterns) last = cfg.patterns;
        m = '0;
        for (; k < last; k++) begin
          int unsigned b = k / REF_LANES;
          int unsigned lane = k % REF_LANES;
          bit any = 1'b0;
          foreach (dvec[n]) dvec[n] = '0;
          for (int unsigned h = hit_first[b]; h < hit_first[b+1]; h++) begin
            int unsigned n = hit_flop[h];
            int unsigned c = net.flop_chain[n];
            if (!hit_lanes[h][lane] || masked(k, c)) continue;
            dvec[net.chain_len[c]-1-net.flop_pos[n]][c%misr_w] ^= 1'b1;
            any = 1'b1;
          end
          if (!any && m == 0) continue;
          for (int unsigned n = 0; n < cfg.shift_len; n++) m = misr_step(misr_w, m, dvec[n]);
        end
        diff[j] = m;
      end
    endfunction

    // Signatures with a fault, after run
    function void fault_signatures(obl_fault_t f, ref obl_vec_t sigs[]);
      obl_vec_t diff[];
      fault_diff(f, diff);
      sigs = new[checkpoints()];
      foreach (sigs[j]) sigs[j] = sig[j] ^ diff[j];
    endfunction

    // Checkpoints at which a fault fails against the golden signatures, after run
    function void fault_fails(obl_fault_t f, ref bit fails[]);
      obl_vec_t diff[];
      fault_diff(f, diff);
      fails = new[checkpoints()];
      foreach (diff[j]) fails[j] = diff[j] != 0;
    endfunction

    // First failing checkpoint of a fault, -1 when it passes
    function int fault_checkpoint(obl_fault_t f);
      bit fails[];
      fault_fails(f, fails);
      foreach (fails[j]) if (fails[j]) return j;
      return -1;
    endfunction

    // Cycles of one pattern without waits
    function longint period();
      longint i = cfg.mode ? cfg.init_steps : 0;
      return (i + cfg.shift_len) * cfg.shift_div + cfg.dead_pre + cfg.capture + cfg.dead_post;
    endfunction

    // Session cycles of a session that runs to its end, plus the cycles steps waited
    function longint session_cycles(longint waits = 0);
      return longint'(cfg.settle) + longint'(cfg.patterns) * period() +
             longint'(cfg.shift_len) * cfg.shift_div + cfg.dead_pre + cfg.reset_cycles +
             cfg.settle + waits;
    endfunction

    // First cycle of STOP after a full loop
    function longint loop_end();
      return longint'(cfg.settle) + longint'(cfg.patterns) * period() +
             longint'(cfg.shift_len) * cfg.shift_div;
    endfunction

    // Session cycles after an abort sampled in cycle a
    function longint abort_cycles(longint a);
      return a + 1 + cfg.dead_pre + cfg.reset_cycles + cfg.settle;
    endfunction

    // Session cycles when the acknowledge is lost in cycle a, after an abort in cycle
    // aborted_at (-1 for none), no waits
    function longint lost_cycles(longint a, longint aborted_at = -1);
      longint stop_start = aborted_at >= 0 ? aborted_at + 1 : loop_end();
      longint reset_start = stop_start + cfg.dead_pre;
      if (a < stop_start) return a + 1 + cfg.dead_pre;
      if (a < reset_start) return reset_start;
      return a + 1;
    endfunction

    // First cycle of the load of pattern k, or of the final unload for k = PATTERNS
    function longint load_start(int unsigned k);
      longint i = cfg.mode ? cfg.init_steps : 0;
      if (k >= cfg.patterns) return cfg.settle + longint'(cfg.patterns) * period();
      return cfg.settle + longint'(k) * period() + i * cfg.shift_div;
    endfunction

    // Cycle of the first and the last capture pulse of pattern k
    function longint first_capture(int unsigned k);
      return load_start(k) + longint'(cfg.shift_len) * cfg.shift_div + cfg.dead_pre;
    endfunction

    function longint last_capture(int unsigned k);
      return first_capture(k) + cfg.capture - 1;
    endfunction

    // Cycle e of the last shift pulse of the last unload that checkpoint j covers
    function longint checkpoint_end(int unsigned j);
      int unsigned last = (j + 1) * cfg.interval;
      if (last > cfg.patterns) last = cfg.patterns;
      return load_start(last) + longint'(cfg.shift_len) * cfg.shift_div - 1;
    endfunction

    // Patterns whose last capture pulse falls in or before a cycle
    function int unsigned applied_by(longint a);
      int unsigned count = 0;
      for (int unsigned k = 0; k < cfg.patterns; k++) if (last_capture(k) <= a) count++;
      return count;
    endfunction

    // Registers after a session without waits, abort or loss, given the MISR values seen
    function obl_outcome_t outcome(obl_vec_t seen[], obl_vec_t expected[]);
      obl_outcome_t o;
      o.result = RES_PASSED;
      o.cycles = session_cycles();
      o.applied = cfg.patterns;
      o.compared = 0;
      o.failed = 0;
      o.first = 0;
      o.fail_sig = '0;
      for (int unsigned j = 0; j < checkpoints(); j++) begin
        bit fail = (seen[j] & width_mask(misr_w)) != (expected[j] & width_mask(misr_w));
        o.compared++;
        if (!fail) continue;
        if (o.failed == 0) begin
          o.first = j;
          o.fail_sig = seen[j] & width_mask(misr_w);
        end
        o.failed++;
        o.result = RES_FAILED;
        if (cfg.stop_on_fail && j + 1 < checkpoints()) begin
          longint a = checkpoint_end(j) + 3;
          o.cycles = abort_cycles(a);
          o.applied = applied_by(a);
          break;
        end
      end
      return o;
    endfunction

    // Registers of a faulty session against the golden signatures, after run
    function obl_outcome_t fault_outcome(obl_fault_t f);
      obl_vec_t sigs[];
      fault_signatures(f, sigs);
      return outcome(sigs, sig);
    endfunction
  endclass

  // GF(2) encoder of test cubes into channel bits of a deterministic pattern
  localparam int unsigned ENC_MAX_WORDS = 40;
  localparam int unsigned ENC_MAX_VARS = 64 * ENC_MAX_WORDS;

  class obl_encoder;
    int unsigned ring_w;
    int unsigned num_inputs;
    int unsigned init_steps;
    int unsigned shift_len;
    int unsigned num_vars;
    int unsigned num_words;
    obl_vec_t    p;

    // Care bits of the cube
    int unsigned care_chain [$];
    int unsigned care_pos   [$];
    bit          care_value [$];

    // Pivot rows, each row holds bits at and below its pivot, the right-hand side apart
    obl_lanes_t  rows       [ENC_MAX_VARS][ENC_MAX_WORDS];
    bit          rhs        [ENC_MAX_VARS];
    int          pivot_row  [ENC_MAX_VARS];
    obl_lanes_t  eq         [ENC_MAX_WORDS];
    int unsigned rank;

    function new(int unsigned ring_w, int unsigned num_inputs, int unsigned init_steps,
                 int unsigned shift_len);
      this.ring_w = ring_w;
      this.num_inputs = num_inputs;
      this.init_steps = init_steps;
      this.shift_len = shift_len;
      num_vars = (init_steps + shift_len) * num_inputs;
      num_words = (num_vars + 63) / 64;
      p = poly(ring_w);
      if (num_words > ENC_MAX_WORDS)
        $fatal(1, "encoder: %0d channel bits per pattern, at most %0d", num_vars, ENC_MAX_VARS);
      clear();
    endfunction

    function void clear();
      care_chain.delete();
      care_pos.delete();
      care_value.delete();
    endfunction

    function void add_care(int unsigned chain, int unsigned pos, bit value);
      care_chain.push_back(chain);
      care_pos.push_back(pos);
      care_value.push_back(value);
    endfunction

    // Reduce the equation in eq and keep it, 0 when it contradicts the earlier ones
    function bit add_equation(bit value);
      for (int w = int'(num_words) - 1; w >= 0; w--) begin
        while (eq[w] != 0) begin
          int bit_index = 63;
          int v;
          int r;
          while (!eq[w][bit_index]) bit_index--;
          v = w * 64 + bit_index;
          r = pivot_row[v];
          if (r < 0) begin
            pivot_row[v] = rank;
            for (int unsigned i = 0; i < num_words; i++) rows[rank][i] = eq[i];
            rhs[rank] = value;
            rank++;
            return 1'b1;
          end
          for (int i = 0; i <= w; i++) eq[i] ^= rows[r][i];
          value ^= rhs[r];
        end
      end
      return value == 1'b0;
    endfunction

    // Encode the cares added since clear. Free channel bits are random with a seed, or 0.
    // Care (c, position q) is PS_c of the ring after m = INIT_STEPS + SHIFT_LEN - 1 - q steps,
    // and channel bit j of step t reaches it with the coefficient (v_c A^(m-1-t))[inj_j].
    function bit encode(ref obl_chan_t bits[], input int unsigned fill_seed = 0);
      bit x[];
      obl_rng fill = new(fill_seed);
      int unsigned total_steps = init_steps + shift_len;
      int unsigned inj[REF_MAX_INPUTS];

      for (int unsigned j = 0; j < num_inputs; j++) inj[j] = injector(ring_w, num_inputs, j);
      for (int unsigned v = 0; v < num_vars; v++) pivot_row[v] = -1;
      rank = 0;
      foreach (care_chain[i]) begin
        obl_vec_t u = '0;
        int unsigned m = total_steps - 1 - care_pos[i];
        for (int unsigned k = 0; k < 3; k++) u[obl_taps::get(ring_w, care_chain[i], k)] = 1'b1;
        for (int unsigned w = 0; w < num_words; w++) eq[w] = '0;
        for (int t = int'(m) - 1; t >= 0; t--) begin
          for (int unsigned j = 0; j < num_inputs; j++)
            if (u[inj[j]]) begin
              int unsigned v = t * num_inputs + j;
              eq[v/64][v%64] = 1'b1;
            end
          u = obl_taps::row_step(ring_w, u);
        end
        if (!add_equation(care_value[i])) return 1'b0;
      end

      // Back-substitute from the lowest pivot up
      x = new[num_vars];
      for (int unsigned v = 0; v < num_vars; v++) begin
        int r = pivot_row[v];
        if (r < 0) begin
          x[v] = fill_seed != 0 ? fill.coin() : 1'b0;
        end else begin
          bit value = rhs[r];
          for (int unsigned w = 0; w <= v / 64; w++) begin
            obl_lanes_t row = rows[r][w];
            if (w == v / 64) row &= (obl_lanes_t'(1) << (v % 64)) - 1;
            for (int unsigned b = 0; b < 64 && row != 0; b++)
              if (row[b]) begin
                row[b] = 1'b0;
                value ^= x[w*64+b];
              end
          end
          x[v] = value;
        end
      end
      bits = new[total_steps];
      for (int unsigned s = 0; s < total_steps; s++) begin
        bits[s] = '0;
        for (int unsigned j = 0; j < num_inputs; j++) bits[s][j] = x[s*num_inputs+j];
      end
      return 1'b1;
    endfunction
  endclass

endpackage
