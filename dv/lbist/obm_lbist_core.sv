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
  obl_fault_t      fault;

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
    fault = NO_FAULT;
    clear_loads();
  endfunction

  // Copies between the chains and the flop-indexed state
  function automatic void get_state();
    foreach (state[f]) state[f] = chains[chain_of[f]][pos_of[f]];
  endfunction

  function automatic void put_state();
    foreach (state[f]) chains[chain_of[f]][pos_of[f]] = state[f];
  endfunction

  function automatic void set_fault(obl_fault_t f);
    fault = f;
  endfunction

  function automatic void clear_fault();
    fault = NO_FAULT;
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
      for (int unsigned f = 0; f < net.num_flops; f++) begin
        net.cur_v[f] = {63'd0, state[f]};
        net.cur_x[f] = '0;
      end
      net.capture(fault);
      for (int unsigned f = 0; f < net.num_flops; f++)
        captured[f] = net.unknown[f] ? 1'($urandom) : net.nxt_v[f][0];
    end

    for (int unsigned f = 0; f < net.num_flops; f++) begin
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
