// Core under test model

module obm_lbist_core
  import obm_lbist_ref_pkg::*;
#(
  parameter int unsigned NUM_CHAINS = 64,
  parameter int unsigned CHAIN_LEN  = 64,
  parameter int unsigned SE_DELAY   = 2,
  parameter int unsigned SEED       = 1,
  parameter int unsigned MAX_LEN    = CHAIN_LEN > 256 ? CHAIN_LEN : 256
) (
  input  logic                  clk_i,
  input  logic                  rst_ni,
  input  logic                  cut_req_i,
  input  logic                  cut_ack_i,
  input  logic                  test_mode_i,
  input  logic                  cut_rst_ni,
  input  logic                  cut_clk_en_i,
  input  logic                  scan_en_i,
  input  logic [NUM_CHAINS-1:0] chain_si_i,
  output logic [NUM_CHAINS-1:0] chain_so_o
);

  localparam int unsigned HISTORY = 16;

  obl_core_netlist net;

  // Capture logic, net n below num_flops is flop n and net num_flops + g is gate g
  localparam int unsigned MAX_NETS = REF_MAX_FLOPS + REF_MAX_GATES;
  int unsigned     num_flops;
  int unsigned     num_gates;
  int unsigned     num_pins;
  obl_gate_e       gate_kind     [REF_MAX_GATES];
  int unsigned     gate_first    [REF_MAX_GATES];
  int unsigned     gate_count    [REF_MAX_GATES];
  int unsigned     pin_net       [REF_MAX_PINS];
  int unsigned     d_net         [REF_MAX_FLOPS];
  bit              is_unknown    [REF_MAX_FLOPS];
  int unsigned     eval_order    [REF_MAX_GATES];
  int unsigned     order_size;
  bit              net_value     [MAX_NETS];

  // Stuck-at site, a gate's output or one pin by its index in pin_net, -1 for none
  int              stuck_gate;
  int              stuck_pin;
  bit              stuck_value;

  // Chain c position p is bit p of chains[c], with flop-indexed copies for captures
  bit [MAX_LEN-1:0] chains       [NUM_CHAINS];
  int unsigned     len_of        [NUM_CHAINS];
  int unsigned     used_chains;
  bit              state         [];
  bit              next_state    [];
  bit              captured      [];
  int unsigned     delay_of      [];
  int unsigned     chain_of      [];
  int unsigned     pos_of        [];
  int unsigned     max_delay;

  // Loads seen before the first capture pulse of each pattern
  bit              loads         [$][];
  longint          load_cycles   [$];
  int unsigned     load_shifts   [$];

  // Scan enable of the last cycles, bit d is d cycles before the current one
  bit [HISTORY-1:0] se_past;
  longint           cycle;
  longint           test_start;
  longint           session_cycles;
  longint           ack_lost_at;
  int unsigned      shifts_since;
  bit               last_pulse_shift;
  bit               owned_test;
  bit               armed;
  bit               prev_req;
  bit               prev_reset_pulse;
  bit               prev_ack;
  bit               prev_test;

  // Check counters
  int unsigned      errors;
  int unsigned      releases;
  int unsigned      releases_reset;
  bit               last_release_reset;
  int unsigned      capture_pulses;
  int unsigned      shift_pulses;
  int unsigned      mixed_pulses;
  int unsigned      reset_pulses;

  logic [NUM_CHAINS-1:0] so_q;
  assign chain_so_o = so_q;

  // Netlist and fault
  function automatic void set_netlist(obl_core_netlist n);
    if (n.num_chains > NUM_CHAINS || n.max_len > MAX_LEN)
      $fatal(1, "core: netlist of %0d chains of up to %0d flops, the model holds %0d of %0d",
             n.num_chains, n.max_len, NUM_CHAINS, MAX_LEN);
    net = n;
    used_chains = n.num_chains;
    state = new[n.num_flops];
    next_state = new[n.num_flops];
    captured = new[n.num_flops];
    delay_of = new[n.num_flops];
    chain_of = new[n.num_flops];
    pos_of = new[n.num_flops];
    max_delay = 0;
    for (int unsigned c = 0; c < NUM_CHAINS; c++) begin
      chains[c] = '0;
      len_of[c] = c < n.num_chains ? n.chain_len[c] : 0;
    end
    foreach (state[f]) begin
      state[f] = n.reset_value[f];
      delay_of[f] = n.se_delay[f];
      chain_of[f] = n.flop_chain[f];
      pos_of[f] = n.flop_pos[f];
      if (delay_of[f] > max_delay) max_delay = delay_of[f];
    end
    put_state();
    copy_logic(n);
    clear_fault();
    clear_loads();
  endfunction

  // Copy the gate list. The copy is taken here only, so a later add_unknown on the class needs
  // another set_netlist.
  function automatic void copy_logic(obl_core_netlist n);
    int unsigned total;
    if (n.num_flops > REF_MAX_FLOPS || n.num_gates > REF_MAX_GATES || n.pin_net.size() > REF_MAX_PINS)
      $fatal(1, "core: %0d flops, %0d gates and %0d pins, the model holds %0d, %0d and %0d",
             n.num_flops, n.num_gates, n.pin_net.size(), REF_MAX_FLOPS, REF_MAX_GATES, REF_MAX_PINS);
    num_flops = n.num_flops;
    num_gates = n.num_gates;
    num_pins = n.pin_net.size();
    total = num_flops + num_gates;

    // Copy and check gates and pins
    for (int unsigned g = 0; g < num_gates; g++) begin
      gate_kind[g] = n.gate_type[g];
      gate_first[g] = n.gate_first[g];
      gate_count[g] = n.gate_inputs[g];
      if (gate_count[g] == 0 || gate_first[g] + gate_count[g] > num_pins)
        $fatal(1, "core: gate %0d has pins %0d to %0d of %0d", g, gate_first[g],
               gate_first[g] + gate_count[g], num_pins);
      if (gate_kind[g] == GATE_NOT && gate_count[g] != 1)
        $fatal(1, "core: inverter %0d has %0d inputs", g, gate_count[g]);
    end
    for (int unsigned i = 0; i < num_pins; i++) begin
      pin_net[i] = n.pin_net[i];
      if (pin_net[i] >= total) $fatal(1, "core: pin %0d on net %0d of %0d", i, pin_net[i], total);
    end

    // Copy flop inputs
    for (int unsigned f = 0; f < num_flops; f++) begin
      is_unknown[f] = n.unknown[f];
      d_net[f] = n.flop_d[f];
      if (!is_unknown[f] && d_net[f] >= total)
        $fatal(1, "core: flop %0d captures net %0d of %0d", f, d_net[f], total);
    end
    order_gates();
  endfunction

  // Order the gates depth-first from the input of every known flop, each after the gates it
  // reads. Gates that reach no known flop are left out, so their faults have no effect, as in
  // the class.
  function automatic void order_gates();
    byte unsigned mark[];
    int unsigned open_gate[$];
    int unsigned open_pin[$];
    mark = new[num_gates];
    order_size = 0;
    for (int unsigned f = 0; f < num_flops; f++) begin
      int unsigned top;
      if (is_unknown[f] || d_net[f] < num_flops || mark[d_net[f]-num_flops] != 0) continue;
      mark[d_net[f]-num_flops] = 1;
      open_gate.push_back(d_net[f] - num_flops);
      open_pin.push_back(0);
      while (open_gate.size() != 0) begin
        int unsigned g;
        int unsigned i;
        top = open_gate.size() - 1;
        g = open_gate[top];
        i = open_pin[top];

        // Place a gate once its inputs are placed
        if (i == gate_count[g]) begin
          mark[g] = 2;
          eval_order[order_size] = g;
          order_size++;
          void'(open_gate.pop_back());
          void'(open_pin.pop_back());
          continue;
        end

        // Descend into an unplaced input gate
        open_pin[top] = i + 1;
        if (pin_net[gate_first[g]+i] >= num_flops) begin
          int unsigned h = pin_net[gate_first[g]+i] - num_flops;
          if (mark[h] == 1) $fatal(1, "core: gate %0d is in a loop through gate %0d", h, g);
          if (mark[h] == 0) begin
            mark[h] = 1;
            open_gate.push_back(h);
            open_pin.push_back(0);
          end
        end
      end
    end
  endfunction

  // Copies between the chains and the flop-indexed state
  function automatic void get_state();
    foreach (state[f]) state[f] = chains[chain_of[f]][pos_of[f]];
  endfunction

  function automatic void put_state();
    foreach (state[f]) chains[chain_of[f]][pos_of[f]] = state[f];
  endfunction

  // Map pin 0 to the gate's output and pin i to its input i - 1
  function automatic void set_fault(obl_fault_t f);
    clear_fault();
    if (f.gate < 0) return;
    if (f.gate >= int'(num_gates) || f.pin > gate_count[f.gate]) begin
      error($sformatf("fault on gate %0d pin %0d, the core has %0d gates", f.gate, f.pin, num_gates));
      return;
    end
    stuck_value = f.value;
    if (f.pin == 0) stuck_gate = f.gate;
    else stuck_pin = int'(gate_first[f.gate] + f.pin - 1);
  endfunction

  function automatic void clear_fault();
    stuck_gate = -1;
    stuck_pin = -1;
    stuck_value = 1'b0;
  endfunction

  // Read a gate input through the stuck-at site
  function automatic bit pin_value(int unsigned p);
    if (int'(p) == stuck_pin) return stuck_value;
    return net_value[pin_net[p]];
  endfunction

  // Evaluate one capture pulse from the flop values in net_value[0 : num_flops - 1]
  function automatic void evaluate();
    for (int unsigned k = 0; k < order_size; k++) begin
      int unsigned g = eval_order[k];
      int unsigned first = gate_first[g];
      int unsigned last = gate_first[g] + gate_count[g];
      bit out;
      case (gate_kind[g])
        GATE_AND: begin
          out = 1'b1;
          for (int unsigned p = first; p < last; p++) if (!pin_value(p)) out = 1'b0;
        end
        GATE_OR: begin
          out = 1'b0;
          for (int unsigned p = first; p < last; p++) if (pin_value(p)) out = 1'b1;
        end
        GATE_XOR: begin
          out = 1'b0;
          for (int unsigned p = first; p < last; p++) out = out != pin_value(p);
        end
        GATE_NOT: out = !pin_value(first);
        default: $fatal(1, "core: gate %0d of unknown kind %0d", g, int'(gate_kind[g]));
      endcase
      if (int'(g) == stuck_gate) out = stuck_value;
      net_value[num_flops+g] = out;
    end
  endfunction

  function automatic void clear_loads();
    loads.delete();
    load_cycles.delete();
    load_shifts.delete();
  endfunction

  function automatic void clear_counts();
    errors = 0;
    releases = 0;
    releases_reset = 0;
    capture_pulses = 0;
    shift_pulses = 0;
    mixed_pulses = 0;
    reset_pulses = 0;
  endfunction

  // Recorded loads
  function automatic int unsigned num_loads();
    return loads.size();
  endfunction

  function automatic bit load_bit(int unsigned k, int unsigned chain, int unsigned pos);
    return loads[k][net.flop(chain, pos)];
  endfunction

  function automatic longint load_cycle(int unsigned k);
    return load_cycles[k];
  endfunction

  function automatic int unsigned load_shift_count(int unsigned k);
    return load_shifts[k];
  endfunction

  function automatic bit flop_value(int unsigned chain, int unsigned pos);
    return chains[chain][pos];
  endfunction

  function automatic bit at_reset();
    get_state();
    foreach (state[f]) if (state[f] != net.reset_value[f]) return 1'b0;
    return 1'b1;
  endfunction

  // Number of loads that differ from a model in any bit, and the first difference
  function automatic int unsigned compare_loads(obl_ref_model model, int unsigned first_pattern,
                                                int unsigned count, output string first_diff);
    int unsigned bad = 0;
    first_diff = "";
    for (int unsigned k = 0; k < count; k++) begin
      bit differs = 1'b0;
      if (k >= loads.size()) begin
        if (first_diff == "") first_diff = $sformatf("pattern %0d: no load seen", first_pattern + k);
        bad++;
        continue;
      end
      for (int unsigned c = 0; c < net.num_chains && !differs; c++)
        for (int unsigned p = 0; p < net.chain_len[c]; p++)
          if (loads[k][net.flop(c, p)] != model.load_bit(first_pattern + k, c, p)) begin
            if (first_diff == "")
              first_diff = $sformatf("pattern %0d chain %0d position %0d: expected %0d, seen %0d",
                                     first_pattern + k, c, p, model.load_bit(first_pattern + k, c, p),
                                     loads[k][net.flop(c, p)]);
            differs = 1'b1;
            break;
          end
      if (differs) bad++;
    end
    return bad;
  endfunction

  // Compare evaluate() with the class's capture on random flop values, 64 per block, without a
  // fault and with random faults. The check overwrites the class's lanes, so call it between
  // sessions only.
  function automatic int unsigned check_capture(int unsigned blocks, int unsigned faults,
                                                int unsigned seed);
    obl_rng rng = new(longint'(seed));
    obl_lanes_t good_v[];
    int unsigned bad = 0;
    int unsigned vectors = 0;
    int unsigned active = 0;
    int          keep_gate = stuck_gate;
    int          keep_pin = stuck_pin;
    bit          keep_value = stuck_value;
    good_v = new[num_flops];
    for (int unsigned b = 0; b < blocks; b++) begin
      for (int unsigned f = 0; f < num_flops; f++) begin
        net.cur_v[f] = rng.lanes();
        net.cur_x[f] = '0;
      end
      for (int unsigned t = 0; t <= faults; t++) begin
        obl_fault_t fault = t == 0 ? NO_FAULT : net.fault_at(rng.below(net.num_faults()));
        bit changed = 1'b0;
        net.capture(fault);
        set_fault(fault);

        // Evaluate each lane here
        for (int unsigned lane = 0; lane < REF_LANES; lane++) begin
          bit differs = 1'b0;
          for (int unsigned f = 0; f < num_flops; f++) net_value[f] = net.cur_v[f][lane];
          evaluate();
          for (int unsigned f = 0; f < num_flops && !differs; f++) begin
            bit seen_x = net.nxt_x[f][lane];
            if (is_unknown[f] ? !seen_x : seen_x || net.nxt_v[f][lane] != net_value[d_net[f]]) begin
              error($sformatf("capture check block %0d lane %0d fault %s flop %0d: class %0s, core %0s",
                              b, lane, net.fault_name(fault), f,
                              seen_x ? "x" : $sformatf("%0d", net.nxt_v[f][lane]),
                              is_unknown[f] ? "x" : $sformatf("%0d", net_value[d_net[f]])));
              differs = 1'b1;
            end
          end
          if (differs) bad++;
          vectors++;
        end

        // Count faults that change a known flop
        foreach (good_v[f]) begin
          if (t == 0) good_v[f] = net.nxt_v[f];
          else if (!is_unknown[f] && net.nxt_v[f] != good_v[f]) changed = 1'b1;
        end
        if (changed) active++;
      end
    end
    stuck_gate = keep_gate;
    stuck_pin = keep_pin;
    stuck_value = keep_value;
    $display("core: capture check on %0d vectors, %0d faults of which %0d change a flop, %0d differ",
             vectors, blocks * faults, active, bad);
    return bad;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("[%0t] core ERROR: %s", $time, text);
  endfunction

  // Build a default netlist
  initial begin
    automatic obl_core_cfg_t c = default_core(NUM_CHAINS, CHAIN_LEN);
    automatic obl_core_netlist n;
    c.seed = SEED;
    c.se_delay = SE_DELAY;
    n = new(c);
    set_netlist(n);
    clear_counts();
  end

  // Each flop of a pulse shifts or captures by its own delayed scan enable
  function automatic void pulse(bit [HISTORY-1:0] se_seen, logic [NUM_CHAINS-1:0] si, bit rst_n);
    bit all_shift = 1'b1;
    bit any_shift = 1'b0;
    for (int unsigned d = 0; d <= max_delay; d++) begin
      if (se_seen[d]) any_shift = 1'b1;
      else all_shift = 1'b0;
    end

    // Shift pulse seen by every flop
    if (all_shift) begin
      for (int unsigned c = 0; c < used_chains; c++) chains[c] = {chains[c][MAX_LEN-2:0], si[c]};
      shift_pulses++;
      return;
    end

    // Capture values, unknown sources take a fresh random value
    get_state();
    if (rst_n) begin
      for (int unsigned f = 0; f < num_flops; f++) net_value[f] = state[f];
      evaluate();
      for (int unsigned f = 0; f < num_flops; f++)
        captured[f] = is_unknown[f] ? 1'($urandom) : net_value[d_net[f]];
    end

    for (int unsigned f = 0; f < num_flops; f++) begin
      if (se_seen[delay_of[f]]) next_state[f] = pos_of[f] == 0 ? si[chain_of[f]] : state[f-1];
      else next_state[f] = rst_n ? captured[f] : net.reset_value[f];
    end
    foreach (state[f]) state[f] = next_state[f];
    put_state();

    if (!rst_n) reset_pulses++;
    else if (any_shift) mixed_pulses++;
    else capture_pulses++;
  endfunction

  initial begin
    se_past = '0;
    cycle = 0;
    test_start = -1;
    session_cycles = -1;
    ack_lost_at = -1;
    shifts_since = 0;
    last_pulse_shift = 1'b0;
    owned_test = 1'b0;
    armed = 1'b0;
    prev_req = 1'b0;
    prev_reset_pulse = 1'b0;
    last_release_reset = 1'b0;
    prev_ack = 1'b0;
    prev_test = 1'b0;
  end

  always @(posedge clk_i) begin
    automatic bit [HISTORY-1:0] se_seen = {se_past[HISTORY-2:0], scan_en_i};
    automatic logic [NUM_CHAINS-1:0] out;

    // Mission values when no session owns the core
    if (!rst_ni) armed = 1'b1;
    if (armed && rst_ni && !cut_req_i && !test_mode_i) begin
      if (cut_clk_en_i !== 1'b1) error("core clock stopped outside a session");
      if (scan_en_i !== 1'b0) error("scan enable high outside a session");
      if (chain_si_i !== '0) error("chain inputs not zero outside a session");
    end
    if (armed && !cut_rst_ni && chain_si_i !== '0) error("chain inputs not zero in the core reset");
    if (armed && rst_ni && test_mode_i && !prev_test && !prev_ack)
      error("test mode rose without an acknowledge in the cycle before");
    if (armed && test_mode_i && !cut_req_i) error("test mode high without a request");

    // Every flop holds its reset state on a release after the core reset
    if (armed && rst_ni && prev_req && !cut_req_i && owned_test) begin
      releases++;
      session_cycles = cycle - test_start;
      last_release_reset = prev_reset_pulse;
      if (prev_reset_pulse) begin
        releases_reset++;
        if (!at_reset()) error("a flop is not at its reset state on the release");
      end
    end
    if (!cut_req_i) owned_test = 1'b0;
    if (owned_test && !cut_ack_i && ack_lost_at < 0) ack_lost_at = cycle - test_start;
    if (test_mode_i && !owned_test) begin
      test_start = cycle;
      ack_lost_at = -1;
    end
    if (test_mode_i) owned_test = 1'b1;

    // Load seen at the first capture pulse of a pattern
    if (cut_clk_en_i && test_mode_i && cut_rst_ni && !scan_en_i && last_pulse_shift) begin
      get_state();
      loads.push_back(state);
      load_cycles.push_back(cycle);
      load_shifts.push_back(shifts_since);
    end

    // Pulses in test mode and in the core reset, mission cycles hold the flops
    prev_reset_pulse = cut_clk_en_i && !cut_rst_ni;
    if (cut_clk_en_i && (test_mode_i || !cut_rst_ni)) begin
      pulse(se_seen, chain_si_i, cut_rst_ni);
      if (scan_en_i) shifts_since++;
      else shifts_since = 0;
      last_pulse_shift = scan_en_i;
    end
    if (!test_mode_i && cut_rst_ni) begin
      last_pulse_shift = 1'b0;
      shifts_since = 0;
    end

    for (int unsigned c = 0; c < NUM_CHAINS; c++) out[c] = len_of[c] != 0 ? chains[c][len_of[c]-1] : 1'b0;
    so_q <= out;
    se_past = se_seen;
    prev_req = cut_req_i;
    prev_ack = cut_ack_i;
    prev_test = test_mode_i;
    cycle++;
  end

endmodule
