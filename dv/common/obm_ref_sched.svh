// Scheduler reference model

  localparam int unsigned REF_NUM_DOMAINS = 8;
  localparam int unsigned REF_MAX_ARRAYS = 128;
  localparam longint unsigned REF_STRIDE_BASE = 720720;
  typedef int unsigned ref_table_t[REF_MAX_ARRAYS];

  // Run lengths without mission traffic, taken from the TRSMarch model once per shape
  longint unsigned run_length_cache[int];

  function automatic longint unsigned run_cycles(int unsigned depth, bit extended);
    int key = 2 * int'(depth) + int'(extended);
    if (!run_length_cache.exists(key)) begin
      trsmarch_model model = new(depth, 1, extended);
      run_length_cache[key] = model.idle_cycles();
    end
    return run_length_cache[key];
  endfunction

  // Map state a given number of cycles into a run without mission traffic: 0 clean, 1 dirty,
  // 2 too close to a step boundary to tell. The map is dirty from the start of M1 scan2 to the
  // end of M2 scan2 and from the start of M4 scan2 to the end of M5 scan2.
  function automatic int unsigned run_map_state(int unsigned depth, bit extended,
                                                longint signed offset, int unsigned margin);
    trsmarch_model model = new(depth, 1, extended);
    longint signed edges[4];
    edges[0] = model.step_cycle(1);
    edges[1] = model.step_cycle(4);
    edges[2] = model.step_cycle(6);
    edges[3] = model.step_cycle(9);
    foreach (edges[i]) if (offset > edges[i] - margin && offset < edges[i] + margin) return 2;
    if (offset < edges[0]) return 0;
    if (offset < edges[1]) return 1;
    if (offset < edges[2]) return 0;
    if (offset < edges[3]) return 1;
    return 0;
  endfunction

  // Event-level model of the run scheduler
  class obm_sched_model;
    int unsigned num_arrays;
    int unsigned depth[$];
    int unsigned domain[$];
    int unsigned weight[REF_NUM_DOMAINS];
    bit domain_enable[REF_NUM_DOMAINS];
    bit extended[REF_NUM_DOMAINS];
    bit array_enable[$];
    int unsigned cap;
    int unsigned age_limit;
    int unsigned decision_cycles;
    int unsigned overhead_cycles;

    // State
    longint unsigned pass_value[REF_NUM_DOMAINS];
    longint unsigned charge[REF_NUM_DOMAINS];
    int unsigned passed_over[REF_NUM_DOMAINS];
    int unsigned array_pointer[REF_NUM_DOMAINS];
    int unsigned domain_pointer;
    bit due[$];
    bit in_flight[$];
    longint unsigned end_time[$];
    bit was_active[REF_NUM_DOMAINS];
    int unsigned candidates[REF_NUM_DOMAINS];
    int unsigned flight[REF_NUM_DOMAINS];

    // Results
    longint unsigned busy_cycles[REF_NUM_DOMAINS];
    longint unsigned starts[REF_NUM_DOMAINS];
    longint unsigned runs[REF_NUM_DOMAINS];
    int unsigned open_at_end[REF_NUM_DOMAINS];
    int unsigned max_in_flight;

    function new(int unsigned num_arrays, ref_table_t depth_table, ref_table_t domain_table);
      this.num_arrays = num_arrays;
      for (int unsigned k = 0; k < num_arrays; k++) begin
        depth.push_back(depth_table[k]);
        domain.push_back(domain_table[k]);
        array_enable.push_back(1'b1);
        due.push_back(1'b0);
        in_flight.push_back(1'b0);
        end_time.push_back(0);
      end
      for (int d = 0; d < REF_NUM_DOMAINS; d++) begin
        weight[d] = 1;
        domain_enable[d] = 1'b0;
        extended[d] = 1'b0;
      end
      cap = 4;
      age_limit = 255;
      decision_cycles = 4;
      overhead_cycles = 8;
    endfunction

    // START down and terminal event up the tree, two cycles per level and two more
    function automatic void set_levels(int unsigned levels);
      overhead_cycles = 2 + 2 * levels;
    endfunction

    function automatic longint unsigned stride(int unsigned domain_index);
      return longint'(REF_STRIDE_BASE / weight[domain_index]);
    endfunction

    function automatic bit candidate(int unsigned k);
      return array_enable[k] && due[k] && !in_flight[k];
    endfunction

    function automatic bit eligible(int unsigned d);
      return domain_enable[d] && candidates[d] != 0;
    endfunction

    function automatic int unsigned domain_in_flight(int unsigned d);
      return flight[d];
    endfunction

    // Pick a domain by lowest pass with round-robin ties, aging first
    function automatic int pick_domain();
      int best = -1;
      for (int step = 0; step < REF_NUM_DOMAINS; step++) begin
        int d = (domain_pointer + step) % REF_NUM_DOMAINS;
        if (!eligible(d)) continue;
        if (age_limit != 0 && passed_over[d] >= age_limit) return d;
      end
      for (int step = 0; step < REF_NUM_DOMAINS; step++) begin
        int d = (domain_pointer + step) % REF_NUM_DOMAINS;
        if (!eligible(d)) continue;
        if (best < 0 || pass_value[d] < pass_value[best]) best = d;
      end
      return best;
    endfunction

    function automatic int pick_array(int unsigned d);
      for (int unsigned step = 1; step <= num_arrays; step++) begin
        int unsigned k = (array_pointer[d] + step) % num_arrays;
        if (domain[k] == d && candidate(k)) return k;
      end
      return -1;
    endfunction

    // Raise the pass of a domain that becomes active after idling
    function automatic void update_activity();
      for (int d = 0; d < REF_NUM_DOMAINS; d++) begin
        bit active = eligible(d) || flight[d] != 0;
        if (active && !was_active[d]) begin
          longint unsigned lowest = '1;
          for (int other = 0; other < REF_NUM_DOMAINS; other++) begin
            if (other == d || !was_active[other]) continue;
            if (pass_value[other] < lowest) lowest = pass_value[other];
          end
          if (lowest != '1 && pass_value[d] < lowest) pass_value[d] = lowest;
        end
        was_active[d] = active;
      end
    endfunction

    // Run for a number of cycles with every array due again at once (PERIOD 0)
    function automatic void run_saturated(longint unsigned cycles);
      longint unsigned now = 0;
      longint unsigned next_decision = 0;
      int unsigned count = 0;
      foreach (busy_cycles[d]) begin
        busy_cycles[d] = 0;
        starts[d] = 0;
        runs[d] = 0;
        pass_value[d] = 0;
        charge[d] = 0;
        passed_over[d] = 0;
        array_pointer[d] = 0;
        was_active[d] = 1'b0;
        candidates[d] = 0;
        flight[d] = 0;
      end
      domain_pointer = 0;
      max_in_flight  = 0;
      for (int unsigned k = 0; k < num_arrays; k++) begin
        due[k] = array_enable[k] && domain_enable[domain[k]];
        in_flight[k] = 1'b0;
        if (candidate(k)) candidates[domain[k]]++;
      end
      update_activity();

      while (now < cycles) begin
        longint unsigned next = cycles;
        longint unsigned step_cycles;
        int chosen;

        // Terminal events at this time
        for (int unsigned k = 0; k < num_arrays; k++) begin
          if (in_flight[k] && end_time[k] <= now) begin
            in_flight[k] = 1'b0;
            charge[domain[k]] -= stride(domain[k]);
            count--;
            flight[domain[k]]--;
            runs[domain[k]]++;
            due[k] = array_enable[k] && domain_enable[domain[k]];
            if (candidate(k)) candidates[domain[k]]++;
          end
        end
        update_activity();

        // One decision every decision_cycles while below the cap
        if (now >= next_decision && count < cap) begin
          chosen = pick_domain();
          if (chosen >= 0) begin
            int k = pick_array(chosen);
            for (int d = 0; d < REF_NUM_DOMAINS; d++) begin
              if (!eligible(d)) passed_over[d] = 0;
              else if (d != chosen) passed_over[d]++;
            end
            passed_over[chosen] = 0;
            domain_pointer = (chosen + 1) % REF_NUM_DOMAINS;
            array_pointer[chosen] = k;
            candidates[chosen]--;
            in_flight[k] = 1'b1;
            end_time[k] = now + run_cycles(depth[k], extended[chosen]) + overhead_cycles;
            charge[chosen] += stride(chosen);
            count++;
            flight[chosen]++;
            starts[chosen]++;
            if (count > max_in_flight) max_in_flight = count;
            next_decision = now + decision_cycles;
            // PERIOD 0 sets the due bit again while the run is in flight
            due[k] = 1'b1;
          end
        end
        update_activity();

        // Advance to the next event
        for (int unsigned k = 0; k < num_arrays; k++)
        if (in_flight[k] && end_time[k] < next) next = end_time[k];
        if (count < cap && next_decision > now && next_decision < next) next = next_decision;
        if (next <= now) next = now + 1;
        step_cycles = next - now;
        for (int d = 0; d < REF_NUM_DOMAINS; d++) begin
          pass_value[d] += charge[d] * step_cycles;
          busy_cycles[d] += longint'(flight[d]) * step_cycles;
        end
        now = next;
      end
      foreach (open_at_end[d]) open_at_end[d] = flight[d];
    endfunction

    function automatic real share(int unsigned d);
      longint unsigned total = 0;
      foreach (busy_cycles[i]) total += busy_cycles[i];
      return total == 0 ? 0.0 : 100.0 * real'(busy_cycles[d]) / real'(total);
    endfunction
  endclass
