// TRSMarch reference model self-test

module obm_model_tb;
  import obm_tb_pkg::*;

  int errors = 0;
  int checks = 0;

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) begin
      errors++;
      if (errors <= 20) $display("ERROR: %s", msg);
      stop_at_error($sformatf("TEST FAILED: %0d errors", errors));
    end
  endfunction

  function automatic fault_t make_fault(ram_state ram, fault_kind_e kind, bit same_word);
    fault_t f;
    f.kind = kind;
    f.vword = $urandom_range(ram.depth - 1, 0);
    f.vbit = $urandom_range(ram.width - 1, 0);
    f.aword = -1;
    f.abit = 0;
    f.avalue = $urandom_range(1, 0);
    f.vvalue = $urandom_range(1, 0);
    f.sense = $urandom_range(1, 0);
    f.on_read = $urandom_range(1, 0);
    if (kind inside {F_CFST, F_CFID, F_CFRD, F_CFIR, F_CFDS, F_CFRR}) begin
      if (same_word) begin
        f.aword = f.vword;
        do f.abit = $urandom_range(ram.width - 1, 0); while (f.abit == f.vbit);
      end else begin
        do f.aword = $urandom_range(ram.depth - 1, 0); while (f.aword == f.vword);
        f.abit = $urandom_range(ram.width - 1, 0);
      end
    end
    return f;
  endfunction

  // Steps in table order, each word in its direction with r, rf and w~ where the table has them
  function automatic void check_op_list(trsmarch_model model);
    int n = model.depth;
    int k = 0;
    int bad = 0;
    check(model.reads() == (model.extended ? 14 : 10) * n && model.writes() == 4 * n, $sformatf(
          "model counts %0d reads, %0d writes at n = %0d", model.reads(), model.writes(), n));
    check(model.idle_cycles() == (model.extended ? 22 : 18) * n, "idle-port run length");
    for (int step = 0; step < TRS_STEPS; step++) begin
      if (model.step_first[step] != k) bad++;
      for (int i = 0; i < n; i++) begin
        int a = step >= 5 ? n - 1 - i : i;
        if (model.op_index(step, i) != k) bad++;
        if (step inside {1, 3, 6, 8}) begin
          if (model.extended) begin
            if (model.ops[k].we || model.ops[k].fetch || model.ops[k].addr != a) bad++;
            if (model.ops[k].last != (i == n - 1)) bad++;
            k++;
          end
          if (model.fetch_index(step, i) != k) bad++;
          if (model.ops[k].we || !model.ops[k].fetch || model.ops[k].addr != a) bad++;
          if (!model.ops[k+1].we || model.ops[k+1].addr != a) bad++;
          k += 2;
        end else begin
          if (model.ops[k].we || model.ops[k].fetch || model.ops[k].addr != a) bad++;
          if (model.ops[k].last != (i == n - 1) || model.ops[k].step != step) bad++;
          k++;
        end
      end
    end
    check(bad == 0 && k == model.ops.size(), $sformatf(
          "operation list at n = %0d, extended %0d: %0d differences", n, model.extended, bad));
  endfunction

  // Map at the end of each step: 0 clean, 1 all complemented, with B where the table gives it
  function automatic void check_step_maps(trsmarch_model model);
    int state[TRS_STEPS] = '{0, 1, 1, 0, 0, 0, 1, 1, 0, 0};
    for (int step = 0; step < TRS_STEPS; step++) begin
      polarity_map map = model.map_after(model.step_first[step+1]);
      bit ok = map.dirty() == state[step];
      for (int a = 0; a < model.depth; a++) if (map.polarity(a) != state[step]) ok = 1'b0;
      if (step == 3) ok &= map.boundary == model.depth;
      if (step == 8) ok &= map.boundary == 0;
      check(ok, $sformatf("map after %s: %s", TRS_STEP_NAMES[step], map.image()));
    end
  endfunction

  // The paper's rule, by the step of the last write-back: M1 and M5 scan2 restore downward
  // from the break, M2 and M4 scan2 upward
  function automatic void check_restore_direction(trsmarch_model model, run_result res, int step,
                                                  int limit);
    int n = model.depth;
    int words = res.restore.size() / 2;
    bit down = step inside {1, 8};
    bit ok = step inside {1, 3, 6, 8};
    if (words == 0) return;
    for (int i = 0; i < words; i++) begin
      int a = res.restore[2*i].addr;
      if (a != res.restore[0].addr + (down ? -i : i) || res.restore[2*i+1].addr != a) ok = 1'b0;
    end
    if (res.restore[2*words-1].addr != (down ? 0 : n - 1)) ok = 1'b0;
    check(ok, $sformatf("restore of %0d words after %0d operations, last write-back in %s",
                        words, limit, step >= 0 ? TRS_STEP_NAMES[step] : "none"));
  endfunction

  // Index of the read that closes the compare of a fail mask bit
  function automatic int close_of(trsmarch_model model, int bit_index);
    for (int step = 0; step < TRS_STEPS; step++)
      if (trs_compare_bit(step) == bit_index)
        return model.step_first[step+1] - (trs_step_scan2(step) ? (model.extended ? 3 : 2) : 1);
    return -1;
  endfunction

  task automatic run_all();
    int unsigned depths[3] = '{64, 100, 128};
    int unsigned widths[3] = '{8, 13, 144};

    // MISR period with zero input
    $display("[model] MISR periods");
    foreach (widths[i]) begin
      int unsigned w = i == 2 ? 16 : widths[i];
      word_t s = 1;
      int period = 0;
      do begin
        s = misr_step(s, '0, w);
        period++;
      end while (s != 1 && period <= (1 << w));
      check(period == (1 << w) - 1, $sformatf("width %0d MISR period %0d", w, period));
    end
    check(obm_tb_misr_poly(8) == 144'h1d, "width 8 polynomial");
    check(obm_tb_misr_poly(144) == 144'h95, "width 144 polynomial");
    begin
      word_t s = 1;
      s = misr_step(s, 'h80, 8);
      check(s == 'h82, $sformatf("MISR example, first state %h", s));
      s = misr_step(s, 'h01, 8);
      check(s == 'h18, $sformatf("MISR example, second state %h", s));
      s = misr_step(s, 'hff, 8);
      check(s == 'hcf, $sformatf("MISR example, third state %h", s));
    end

    // Operation list against the element table
    $display("[model] operation list and map at the end of each step");
    foreach (depths[i]) begin
      for (int ext = 0; ext < 2; ext++) begin
        int n = int'(depths[i]);
        trsmarch_model model = new(n, widths[i], ext);
        check_op_list(model);
        check_step_maps(model);
      end
    end

    // Fault-free runs: pass, exact counts, contents kept
    $display("[model] fault-free runs");
    for (int rep = 0; rep < 20; rep++) begin
      foreach (depths[i]) begin
        ram_state ram = new(i, depths[i], widths[i]);
        ram_state copy = ram.clone();
        bit ext = rep % 2;
        int n = int'(depths[i]);
        test_op_t ops[$];
        run_result res = trsmarch_model::run(ram, ext, 1'b1);
        trsmarch_model::op_list(n, ext, ops);
        check(res.fail_mask == 0, $sformatf(
              "fault-free %0dx%0d failed %h", n, widths[i], res.fail_mask));
        check(res.reads == (ext ? 14 : 10) * n && res.writes == 4 * n, $sformatf(
              "%0d words: %0d reads %0d writes", n, res.reads, res.writes));
        check(ops.size() == res.ops.size(), "operation list length");
        check(res.map_errors == 0 && !res.map.dirty() && res.restore.size() == 0,
              "illegal step or dirty map in a whole run");
        foreach (ram.mem[a]) check(ram.mem[a] == copy.mem[a], "contents changed by a run");
      end
    end

    // Single faults of Theorems 1 to 3
    $display("[model] single SAF, TF, CFst and CFid faults");
    begin
      fault_kind_e kinds[5] = '{F_SAF, F_TF_UP, F_TF_DOWN, F_CFST, F_CFID};
      foreach (kinds[c]) begin
        int caught = 0;
        for (int rep = 0; rep < 200; rep++) begin
          ram_state  ram = new(0, 64, 8);
          run_result res;
          ram.inject(make_fault(ram, kinds[c], 1'b0));
          res = trsmarch_model::run(ram, 1'b0);
          if (res.fail_mask != 0) caught++;
        end
        $display("  class %0d: %0d of 200 caught", kinds[c], caught);
        check(caught == 200, $sformatf("fault class %0d missed %0d", kinds[c], 200 - caught));
      end
    end

    // Same-word CFst once per background
    begin
      int caught = 0;
      for (int rep = 0; rep < 2000; rep++) begin
        ram_state ram = new(0, 64, 8);
        ram.inject(make_fault(ram, F_CFST, 1'b1));
        if (trsmarch_model::run(ram, 1'b0).fail_mask != 0) caught++;
      end
      $display("  same-word CFst: %0d of 2000 caught in one run (theory 25%%)", caught);
      check(caught > 400 && caught < 600, "same-word CFst detection far from 25%");
    end

    // Single-cell read faults in extended runs
    $display("[model] read faults in extended runs");
    begin
      fault_kind_e kinds[3] = '{F_RDF, F_DRDF, F_IRF};
      foreach (kinds[c]) begin
        int caught = 0;
        for (int rep = 0; rep < 200; rep++) begin
          ram_state ram = new(0, 64, 8);
          ram.inject(make_fault(ram, kinds[c], 1'b0));
          if (trsmarch_model::run(ram, 1'b1).fail_mask != 0) caught++;
        end
        check(caught == 200, $sformatf("read fault class %0d missed %0d", kinds[c], 200 - caught));
      end
    end

    // Partial runs and their restores
    $display("[model] partial runs and restores");
    for (int rep = 0; rep < 200; rep++) begin
      int i = rep % 3;
      bit ext = (rep / 3) % 2;
      ram_state ram = new(i, depths[i], widths[i]);
      ram_state copy = ram.clone();
      trsmarch_model model = new(depths[i], widths[i], ext);
      int limit = $urandom_range(model.ops.size(), 0);
      run_result res = model.execute(ram, limit);
      int step = -1;
      int complemented = 0;
      foreach (ram.mem[a]) if (ram.mem[a] != copy.mem[a]) complemented++;
      for (int k = 0; k < limit; k++) if (model.ops[k].we) step = model.ops[k].step;
      check(res.fail_mask == 0 && res.map_errors == 0, $sformatf(
            "partial run of %0d operations: mask %h, %0d illegal steps", limit, res.fail_mask,
            res.map_errors));
      check(res.reads + res.writes == limit, "partial run operation count");
      check(res.restore.size() == 2 * complemented, $sformatf(
            "partial run of %0d operations: %0d restore operations, %0d words complemented",
            limit, res.restore.size(), complemented));
      foreach (ram.mem[a])
        check(ram.mem[a] == (res.map.polarity(a) ? ~copy.mem[a] & ram.mask : copy.mem[a]),
              "raw word differs from the map");
      check_restore_direction(model, res, step, limit);
      model.apply_restore(ram, res);
      check(!res.map.dirty() && res.map_errors == 0, "map dirty after the restore");
      foreach (ram.mem[a]) check(ram.mem[a] == copy.mem[a], "contents changed by a restore");
    end

    // A partial run reports only compares made before its limit
    begin
      int subset_errors = 0;
      for (int rep = 0; rep < 200; rep++) begin
        ram_state ram = new(0, 64, 8);
        trsmarch_model model = new(64, 8, rep % 2);
        int limit = $urandom_range(model.ops.size(), 0);
        run_result whole;
        run_result part;
        ram.inject(make_fault(ram, F_SAF, 1'b0));
        whole = model.execute(ram.clone());
        part = model.execute(ram.clone(), limit);
        if ((part.fail_mask & ~whole.fail_mask) != 0) subset_errors++;
        foreach (part.fail_mask[b])
          if (part.fail_mask[b] != whole.fail_mask[b] && close_of(model, b) < limit) subset_errors++;
      end
      check(subset_errors == 0, $sformatf("%0d partial fail masks differ from the whole run",
                                          subset_errors));
    end

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial run_all();

endmodule
