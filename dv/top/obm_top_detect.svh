// Fault detection campaign

  function automatic fault_t random_fault(int k, fault_kind_e kind, bit same_word = 1'b0);
    fault_t f;
    int n = int'(DEPTH_T[k]);
    int w = int'(WIDTH_T[k]);
    f.kind = kind;
    f.vword = $urandom_range(n - 1, 0);
    f.vbit = $urandom_range(w - 1, 0);
    f.aword = -1;
    f.abit = 0;
    f.avalue = $urandom_range(1, 0);
    f.vvalue = $urandom_range(1, 0);
    f.sense = $urandom_range(1, 0);
    f.on_read = $urandom_range(1, 0);
    if (kind inside {F_CFST, F_CFID, F_CFRD, F_CFIR, F_CFDS, F_CFRR}) begin
      if (same_word) begin
        f.aword = f.vword;
        do f.abit = $urandom_range(w - 1, 0); while (f.abit == f.vbit);
      end else begin
        do f.aword = $urandom_range(n - 1, 0); while (f.aword == f.vword);
        f.abit = $urandom_range(w - 1, 0);
      end
    end
    return f;
  endfunction

  // Refill an idle array with a new background through the backdoor
  function automatic void fresh_background(int k);
    foreach (rams[k].mem[a]) rams[k].mem[a] = rams[k].random_word();
    adopt_contents(k);
  endfunction

  // Run every array once with the given faults and compare with the model
  int model_mismatches;
  bit mode_extended;

  // Set the run mode of every domain
  task automatic set_mode(bit extended);
    for (int d = 0; d < 8; d++)
      reg_write(dreg(d, REG_DCTRL), {8'd0, 8'd8, 3'd0, 5'd1, 6'd0, extended, 1'b1});
    mode_extended = extended;
  endtask

  task automatic fault_batch(fault_t faults[N], bit extended, output bit detected[N],
                             output bit predicted[N], input bit predictable[N]);
    run_result expected[N];
    logic [31:0] all = '1 >> (32 - N);
    if (extended != mode_extended) set_mode(extended);
    foreach (faults[k]) begin
      rams[k].clear_faults();
      faulty[k] = faults[k].kind != F_NONE;
      if (faulty[k]) rams[k].inject(faults[k]);
      expected[k] = trsmarch_model::run(rams[k].clone(), extended);
      predicted[k] = expected[k].fail_mask != 0;
    end
    make_due(all);
    wait_quiet(all, 100_000, "detection batch");
    foreach (faults[k]) begin
      status_t s;
      read_status(k, s);
      detected[k] = s.outcome == OUTCOME_FAIL;
      if (s.outcome != OUTCOME_PASS && s.outcome != OUTCOME_FAIL)
        fail($sformatf("array %0d outcome %0d in a detection run", k, s.outcome));
      if (!faulty[k]) check(!detected[k], $sformatf("false fail on fault-free array %0d", k));
      if (predictable[k] && (s.fail_mask != expected[k].fail_mask ||
                             (s.fail_mask != 0 && s.first_pair != expected[k].first_pair))) begin
        model_mismatches++;
        if (model_mismatches <= 10)
          $display("  model mismatch: array %0d %s, mask %h pair %0d, model %h pair %0d", k,
                   fault_name(faults[k]), s.fail_mask, s.first_pair, expected[k].fail_mask,
                   expected[k].first_pair);
      end
      if (!faulty[k]) void'(check_contents(k, "fault-free detection run"));
    end
  endtask

  task automatic test_detect();
    fault_t faults[N];
    bit detected[N];
    bit predicted[N];
    bit predictable[N];
    int target_count;
    int injected[4];
    int caught[4];
    int false_runs = 0;
    int false_fails = 0;
    string misses[$];
    fault_kind_e basic[4] = '{F_SAF, F_TF_UP, F_CFST, F_CFID};
    string basic_names[4] = '{"SAF", "TF", "CFst_dw", "CFid_dw"};
    test_name = "detect";
    if (!$value$plusargs("injections=%d", target_count)) target_count = 5000;
    model_mismatches = 0;
    reset_all();
    setup(16);
    mode_extended = 1'b0;

    // Fault-free runs
    for (int batch = 0; batch < 8; batch++) begin
      foreach (faults[k]) begin
        faults[k].kind = F_NONE;
        predictable[k] = 1'b1;
      end
      fault_batch(faults, batch % 2 == 1, detected, predicted, predictable);
      foreach (detected[k]) begin
        false_runs++;
        if (detected[k]) false_fails++;
      end
      foreach (faults[k]) fresh_background(k);
    end

    // Single SAF, TF and different-word CFst and CFid
    $display("[detect] %0d single SAF, TF, CFst and CFid injections, base runs", target_count);
    for (int done = 0; done < target_count; done += N) begin
      foreach (faults[k]) begin
        int cls = (done + k) % 4;
        faults[k] = random_fault(k, basic[cls]);
        if (cls == 1 && $urandom_range(1, 0)) faults[k].kind = F_TF_DOWN;
        predictable[k] = 1'b1;
      end
      fault_batch(faults, 1'b0, detected, predicted, predictable);
      foreach (faults[k]) begin
        int cls = (done + k) % 4;
        if (done + k >= target_count) continue;
        injected[cls]++;
        if (detected[k]) caught[cls]++;
        else misses.push_back($sformatf("array %0d %s", k, fault_name(faults[k])));
        fresh_background(k);
        rams[k].clear_faults();
        faulty[k] = 1'b0;
      end
      if ((done / N) % 50 == 0) $display("  %0d injections done", done + N);
    end
    begin
      int total_injected = 0;
      int total_caught = 0;
      foreach (injected[c]) begin
        total_injected += injected[c];
        total_caught += caught[c];
        $display("FIGURE detect_%s %0.2f target 99 (%0d of %0d)", basic_names[c],
                 100.0 * caught[c] / injected[c], caught[c], injected[c]);
      end
      $display("FIGURE detect_single %0.2f target 99 (%0d of %0d)",
               100.0 * total_caught / total_injected, total_caught, total_injected);
      check(total_caught * 100 >= total_injected * 99, "single-fault detection below 99%");
      foreach (misses[i]) $display("  miss: %s", misses[i]);
    end

    // Read faults in extended and in base runs
    $display("[detect] read faults");
    begin
      fault_kind_e reads[8] = '{F_RDF, F_DRDF, F_IRF, F_RRF, F_CFRD, F_CFIR, F_CFDS, F_CFRR};
      string read_names[8] = '{"RDF", "DRDF", "IRF", "RRF", "CFrd", "CFir", "CFds", "CFrr"};
      for (int mode = 1; mode >= 0; mode--) begin
        int rinjected[8];
        int rcaught[8];
        for (int batch = 0; batch < 20; batch++) begin
          foreach (faults[k]) begin
            int cls = (batch * N + k) % 8;
            faults[k] = random_fault(k, reads[cls]);
            predictable[k] = !(reads[cls] inside {F_RRF, F_CFRR});
          end
          fault_batch(faults, mode == 1, detected, predicted, predictable);
          foreach (faults[k]) begin
            int cls = (batch * N + k) % 8;
            rinjected[cls]++;
            if (detected[k]) rcaught[cls]++;
            fresh_background(k);
            rams[k].clear_faults();
            faulty[k] = 1'b0;
          end
        end
        foreach (reads[c]) begin
          string mode_name = "base";
          if (mode == 1) mode_name = "extended";
          $display("FIGURE read_%s_%s %0.1f target reported (%0d of %0d)", read_names[c],
                   mode_name,
                   100.0 * rcaught[c] / rinjected[c], rcaught[c], rinjected[c]);
        end
      end
    end

    // Same-word CFst over ten runs with fresh backgrounds
    $display("[detect] same-word CFst over ten runs");
    begin
      int first_run[$];
      int total = 0;
      int by_run[11];
      for (int batch = 0; batch < 10; batch++) begin
        int found[N];
        foreach (faults[k]) begin
          faults[k] = random_fault(k, F_CFST, 1'b1);
          predictable[k] = 1'b1;
          found[k] = 0;
        end
        for (int r = 1; r <= 10; r++) begin
          // New background through the mission port
          foreach (faults[k]) begin
            for (int a = 0; a < int'(DEPTH_T[k]); a++) begin
              access_t acc;
              acc.we = 1'b1;
              acc.addr = a;
              acc.data = rams[k].random_word();
              agents[k].directed.push_back(acc);
            end
          end
          wait_cycles(int'(DEPTH_T[0]) + 8);
          fault_batch(faults, 1'b0, detected, predicted, predictable);
          foreach (faults[k]) if (detected[k] && found[k] == 0) found[k] = r;
        end
        foreach (faults[k]) begin
          total++;
          by_run[found[k]]++;
          if (found[k] == 0) misses.push_back($sformatf("ten runs: array %0d %s", k,
                                                        fault_name(faults[k])));
          rams[k].clear_faults();
          faulty[k] = 1'b0;
          fresh_background(k);
        end
      end
      begin
        int cumulative = 0;
        for (int r = 1; r <= 10; r++) begin
          string target = "none";
          if (r == 10) target = "90";
          cumulative += by_run[r];
          $display("FIGURE cfst_same_word_r%0d %0.1f target %s (theory 1-(3/4)^r %0.1f, %0d of %0d)",
                   r, 100.0 * cumulative / total, target,
                   100.0 * (1.0 - (0.75 ** r)), cumulative, total);
        end
        check(cumulative * 10 >= total * 9, "same-word CFst detection after ten runs below 90%");
        for (int i = 0; i < misses.size(); i++)
          if (misses[i].substr(0, 9) == "ten runs: ") $display("  miss: %s", misses[i]);
      end
    end

    $display("FIGURE false_fails %0d target 0 (%0d fault-free runs)", false_fails, false_runs);
    check(false_fails == 0, "false fails on fault-free arrays");
    $display("FIGURE model_mismatches %0d target 0", model_mismatches);
    check(model_mismatches == 0, "design and reference model disagree on fail masks");
  endtask
