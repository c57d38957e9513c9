// TRSMarch reference model

  // Steps of the element table, in run order
  localparam int TRS_STEPS = 10;
  localparam int TRS_COMPARES = 8;
  localparam string TRS_STEP_NAMES[TRS_STEPS] = '{
      "M1 scan1",
      "M1 scan2",
      "M2 scan1",
      "M2 scan2",
      "M3",
      "M4 scan1",
      "M4 scan2",
      "M5 scan1",
      "M5 scan2",
      "M6"
  };

  function automatic bit trs_step_down(int step);
    return step >= 5;
  endfunction

  function automatic bit trs_step_scan2(int step);
    return step inside {1, 3, 6, 8};
  endfunction

  function automatic bit trs_step_inverted(int step);
    return step inside {2, 3, 7, 8};
  endfunction

  // Fail mask bit set by the signature of a step, -1 where the step only loads R
  function automatic int trs_compare_bit(int step);
    case (step)
      1: return 0;
      2: return 1;
      3: return 2;
      4: return 3;
      6: return 4;
      7: return 5;
      8: return 6;
      9: return 7;
      default: return -1;
    endcase
  endfunction

  // Signature register with the specified feedback
  function automatic word_t misr_step(word_t state, word_t data, int unsigned width);
    word_t mask = '0;
    word_t next;
    for (int b = 0; b < int'(width); b++) mask[b] = 1'b1;
    next = (state << 1) & mask;
    if (state[width-1]) next ^= obm_tb_misr_poly(width);
    return (next ^ data) & mask;
  endfunction

  // One test operation. A read is compressed, a fetch (rf) is not, and a write is the
  // complement of the word returned by the fetch before it. Restore operations have step -1.
  typedef struct {
    bit we;
    int addr;
    int step;
    bit down;
    bit fetch;
    bit last;
  } test_op_t;

  // Polarity map of one wrapper, kept canonical
  class polarity_map;
    int depth;
    int boundary;
    bit p_low;
    bit p_high;

    function new(int depth);
      this.depth = depth;
      reset();
    endfunction

    function void reset();
      boundary = 0;
      p_low = 1'b0;
      p_high = 1'b0;
    endfunction

    function polarity_map copy();
      polarity_map c = new(depth);
      c.boundary = boundary;
      c.p_low = p_low;
      c.p_high = p_high;
      return c;
    endfunction

    function bit polarity(int a);
      return a < boundary ? p_low : p_high;
    endfunction

    function bit dirty();
      return (boundary > 0 && p_low) || (boundary < depth && p_high);
    endfunction

    // Word the next restoring step complements, and its direction
    function int edge_word(output bit down);
      down = boundary > 0 && p_low;
      return down ? boundary - 1 : boundary;
    endfunction

    // Complement word a with a step up or down. An illegal step leaves the map alone.
    function bit step(int a, bit down);
      bit uniform = p_low == p_high;
      bit inside_map = boundary > 0 && boundary < depth;
      bit old;
      if (!down) begin
        if (!(a == boundary && inside_map) && !(uniform && a == 0)) return 1'b0;
        if (uniform) boundary = 0;
        old = polarity(a);
        boundary = a + 1;
        p_low = !old;
      end else begin
        if (!(a == boundary - 1 && inside_map) && !(uniform && a == depth - 1)) return 1'b0;
        if (uniform) boundary = depth;
        old = polarity(a);
        boundary = a;
        p_high = !old;
      end

      // Make canonical
      if (boundary == depth) p_high = p_low;
      if (boundary == 0) p_low = p_high;
      return 1'b1;
    endfunction

    function string image();
      return $sformatf("B = %0d, P_low = %0d, P_high = %0d", boundary, p_low, p_high);
    endfunction
  endclass

  // Outcome of a whole or partial run
  class run_result;
    bit                 extended;
    int                 reads;
    int                 writes;
    bit          [ 7:0] fail_mask;
    int                 first_pair;
    word_t              sig        [TRS_STEPS];
    test_op_t           ops        [$];
    polarity_map        map;
    test_op_t           restore    [$];
    int                 map_errors;
  endclass

  // TRSMarch on one array: operation list, access counts, signatures, compares and the map
  class trsmarch_model;
    int       depth;
    int       width;
    bit       extended;
    test_op_t ops        [$];
    int       step_first [TRS_STEPS+1];

    function new(int depth, int width, bit extended);
      this.depth = depth;
      this.width = width;
      this.extended = extended;
      build();
    endfunction

    // List the operations step by step, word by word
    function void build();
      ops.delete();
      for (int step = 0; step < TRS_STEPS; step++) begin
        bit down = trs_step_down(step);
        step_first[step] = ops.size();
        for (int i = 0; i < depth; i++) begin
          int a = down ? depth - 1 - i : i;
          bit last = i == depth - 1;
          if (!trs_step_scan2(step)) begin
            ops.push_back('{we: 1'b0, addr: a, step: step, down: down, fetch: 1'b0, last: last});
            continue;
          end
          if (extended)
            ops.push_back('{we: 1'b0, addr: a, step: step, down: down, fetch: 1'b0, last: last});
          ops.push_back('{we: 1'b0, addr: a, step: step, down: down, fetch: 1'b1, last: 1'b0});
          ops.push_back('{we: 1'b1, addr: a, step: step, down: down, fetch: 1'b0, last: 1'b0});
        end
      end
      step_first[TRS_STEPS] = ops.size();
    endfunction

    function int reads();
      int count = 0;
      foreach (ops[k]) if (!ops[k].we) count++;
      return count;
    endfunction

    function int writes();
      return ops.size() - reads();
    endfunction

    // Shortest run on an idle port: one cycle per operation and one more before each
    // write-back, because the fetched word is registered first
    function int idle_cycles();
      return ops.size() + writes();
    endfunction

    // Cycles on an idle port before a step starts, counted as idle_cycles does
    function int step_cycle(int step);
      int cycles = step_first[step];
      for (int k = 0; k < step_first[step]; k++) if (ops[k].we) cycles++;
      return cycles;
    endfunction

    function int ops_per_word(int step);
      return !trs_step_scan2(step) ? 1 : (extended ? 3 : 2);
    endfunction

    // Index of an operation: the slot-th operation on the i-th word of a step
    function int op_index(int step, int i, int slot = 0);
      return step_first[step] + i * ops_per_word(step) + slot;
    endfunction

    // Index of the fetch on the i-th word of a scan2 step
    function int fetch_index(int step, int i);
      return op_index(step, i, extended ? 1 : 0);
    endfunction

    // Map after the first op_limit operations, from the write-backs alone
    function polarity_map map_after(int op_limit);
      polarity_map map = new(depth);
      for (int k = 0; k < op_limit && k < ops.size(); k++) begin
        if (ops[k].we) void'(map.step(ops[k].addr, ops[k].down));
      end
      return map;
    endfunction

    // Fetch and write-back pairs that clean a map, in issue order
    function void restore_list(polarity_map map, ref test_op_t restore[$]);
      polarity_map walk = map.copy();
      restore.delete();
      for (int i = 0; i < depth && walk.dirty(); i++) begin
        bit down;
        int a = walk.edge_word(down);
        restore.push_back('{we: 1'b0, addr: a, step: -1, down: down, fetch: 1'b1, last: 1'b0});
        restore.push_back('{we: 1'b1, addr: a, step: -1, down: down, fetch: 1'b0, last: 1'b0});
        void'(walk.step(a, down));
      end
    endfunction

    // Run the first op_limit operations on ram (all when negative). A compare is made
    // only when the read that closes it is below close_limit, which stands for the
    // reads that returned before an abort.
    function run_result execute(ram_state ram, int op_limit = -1, int close_limit = -1,
                                bit keep_ops = 1'b0);
      run_result res = new();
      word_t seed = 1;
      word_t state = seed;
      word_t reference_value = '0;
      word_t fetched = '0;
      if (op_limit < 0 || op_limit > ops.size()) op_limit = ops.size();
      if (close_limit < 0) close_limit = op_limit;
      res.extended = extended;
      res.map = new(depth);
      res.map_errors = 0;
      for (int k = 0; k < op_limit; k++) begin
        test_op_t op = ops[k];
        if (keep_ops) res.ops.push_back(op);

        // Write back the complement of the fetched raw word
        if (op.we) begin
          ram.write(op.addr, ~fetched & ram.mask);
          res.writes++;
          if (!res.map.step(op.addr, op.down)) res.map_errors++;
          continue;
        end

        // Fetch, or read into the signature of the step
        begin
          word_t data = ram.read(op.addr);
          res.reads++;
          if (op.fetch) begin
            fetched = data;
            continue;
          end
          if (trs_step_inverted(op.step)) data = ~data & ram.mask;
          state = misr_step(state, data, width);
        end
        if (!op.last) continue;

        // Close the signature and make its compare
        res.sig[op.step] = state;
        state = seed;
        if (k < close_limit) begin
          int cmp = trs_compare_bit(op.step);
          word_t against = trs_step_scan2(op.step) ? res.sig[op.step-1] : reference_value;
          if (cmp >= 0 && res.sig[op.step] != against) res.fail_mask[cmp] = 1'b1;
        end
        if (!trs_step_scan2(op.step)) reference_value = res.sig[op.step];
      end
      res.first_pair = 0;
      for (int b = TRS_COMPARES - 1; b >= 0; b--) if (res.fail_mask[b]) res.first_pair = b;
      restore_list(res.map, res.restore);
      return res;
    endfunction

    // Apply the restore of a partial run to ram, leaving the map clean
    function void apply_restore(ram_state ram, run_result res);
      word_t fetched = '0;
      foreach (res.restore[i]) begin
        bit down;
        int a = res.restore[i].addr;
        if (!res.restore[i].we) begin
          fetched = ram.read(a);
          continue;
        end
        ram.write(a, ~fetched & ram.mask);
        if (res.map.edge_word(down) != a || down != res.restore[i].down) res.map_errors++;
        else if (!res.map.step(a, down)) res.map_errors++;
      end
    endfunction

    // Whole run on ram in the given mode
    static function run_result run(ram_state ram, bit extended, bit keep_ops = 1'b0);
      trsmarch_model model = new(ram.depth, ram.width, extended);
      return model.execute(ram, -1, -1, keep_ops);
    endfunction

    // Operations of a whole run in issue order
    static function void op_list(int n, bit extended, ref test_op_t ops[$]);
      trsmarch_model model = new(n, 8, extended);
      ops = model.ops;
    endfunction
  endclass
