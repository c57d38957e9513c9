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

    $display("checks %0d, errors %0d", checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  endtask

  initial run_all();

endmodule
