// Reference analyzer against the exhaustive search

module obm_repair_ana_model_tb;
  import obm_repair_pkg::*;
  import obm_repair_ana_pkg::*;
  import obm_tb_pkg::word_t;
  import obm_tb_pkg::obm_tb_prng;

  obm_tb_prng  prng;
  int unsigned errors = 0;
  int unsigned records = 0;
  int unsigned repairable  [CLASS_COUNT] = '{default: 0};
  int unsigned unrepairable[CLASS_COUNT] = '{default: 0};

  // Draw one map, run both sides and compare them
  function automatic void check_map(int n);
    int mem = prng.below(OBR_MAX_MEMS);
    ana_map map = new(n, mem, ANA_GEOM[mem]);
    ana_slot_model model;
    ana_solver solver;
    obr_row_t written;
    string verdict;
    map.draw(prng, ana_map::draw_class(prng));
    model = new(map.geom, map.base);
    foreach (map.record_addr[i]) model.fail(map.record_addr[i], map.record_mask[i]);
    written = model.result();
    solver  = new(map.geom, map.base, map.cells);
    records += map.record_addr.size();

    verdict = solver.judge(written);
    if (verdict == "" && model.spent() != solver.minimum)
      verdict = $sformatf("model spent %0d, search found %0d", model.spent(), solver.minimum);
    if (verdict == "" && solver.minimum >= 0 && written.state != ana_row_state(written))
      verdict = "state does not match the spares";
    if (verdict != "") begin
      errors++;
      if (errors <= 20) begin
        $display("ERROR: map %0d mem %0d class %s: %s", n, mem, class_name(map.cls), verdict);
        $display("  base    %s", row_text(map.base));
        $display("  written %s", row_text(written));
      end
    end
    if (solver.minimum >= 0) repairable[map.cls]++;
    else unrepairable[map.cls]++;
  endfunction

  initial begin : run
    int unsigned maps = 10000;
    int unsigned seed = 11;
    void'($value$plusargs("maps=%d", maps));
    void'($value$plusargs("seed=%d", seed));
    prng = new(seed);
    for (int n = 0; n < int'(maps); n++) begin
      check_map(n);
      if ((n + 1) % 5000 == 0) $display("progress: %0d maps, %0d errors", n + 1, errors);
    end

    // Report by class
    for (int c = 0; c < CLASS_COUNT; c++) begin
      $display("class %-8s repairable %6d unrepairable %6d", class_name(c), repairable[c],
               unrepairable[c]);
    end
    $display("maps %0d, records %0d, mean %0d records per map", maps, records, records / maps);
    if (errors == 0) $display("TEST PASSED: %0d maps, model and search agree", maps);
    else $display("TEST FAILED: %0d maps where model and search disagree", errors);
    $finish;
  end
endmodule
