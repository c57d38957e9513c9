// Random fault maps against the reference model and the exhaustive search

localparam int STAGE_PRELOAD = 0;
localparam int STAGE_STREAM = 1;
localparam int STAGE_WRITE = 2;
localparam int STAGE_READBACK = 3;
localparam int MAX_LISTED = 200;

ana_job jobs[int];
int unsigned class_maps[CLASS_COUNT];
int unsigned class_repairable[CLASS_COUNT];
int unsigned class_unrepairable[CLASS_COUNT];
int unsigned class_wrong[CLASS_COUNT];
int unsigned listed = 0;

initial begin
  foreach (class_maps[c]) begin
    class_maps[c] = 0;
    class_repairable[c] = 0;
    class_unrepairable[c] = 0;
    class_wrong[c] = 0;
  end
end

function automatic void list_disagreement(ana_job job, string verdict);
  class_wrong[job.map.cls]++;
  listed++;
  if (listed > MAX_LISTED) return;
  $display("DISAGREE: map %0d memory %0d (%0d x %0d, row_mux %0d, spares %0d/%0d) class %s: %s",
           job.map.id, job.map.mem, job.map.geom.depth, job.map.geom.width, job.map.geom.row_mux,
           job.map.geom.spare_rows, job.map.geom.spare_ios, class_name(job.map.cls), verdict);
  $display("  preload  %s", row_text(job.map.base));
  $display("  model    %s", row_text(ref_model.table_rows[job.map.mem]));
  $display("  written  %s", row_text(job.observed));
  for (int i = 0; i < job.map.record_addr.size() && i < 12; i++)
  $display("  FAIL %0d: addr %0d mask %h", i, job.map.record_addr[i], job.map.record_mask[i]);
  if (job.map.record_addr.size() > 12)
    $display("  ... %0d FAIL records in all", job.map.record_addr.size());
endfunction

// Judge the row that an END of the exact test wrote
function automatic void exact_written(int tag, obr_row_t row, obr_row_t expect_row);
  ana_job job;
  string  verdict;
  if (!jobs.exists(tag)) begin
    fail($sformatf("table write for unknown analysis %0d", tag));
    return;
  end
  job = jobs[tag];
  job.written = 1'b1;
  job.observed = row;
  verdict = job.solver.judge(row);
  if (verdict == "" && row != expect_row) verdict = "row differs from the model";
  if (verdict != "") begin
    list_disagreement(job, verdict);
    fail($sformatf("map %0d: %s", job.map.id, verdict));
  end
endfunction

// Draw an analysis for a memory that no other one uses
function automatic ana_job new_job(int id, const ref bit busy[int]);
  ana_map map;
  ana_job job;
  ana_slot_model model;
  int mem;
  do mem = prng.below(NUM_MEMS); while (busy.exists(mem));
  map = new(id, mem, GEOM[mem]);
  map.draw(prng, ana_map::draw_class(prng));
  job   = new(map);

  // Cross-check the model and the search on the map itself
  model = new(map.geom, map.base);
  foreach (map.record_addr[i]) model.fail(map.record_addr[i], map.record_mask[i]);
  if (model.spent() != job.solver.minimum) begin
    list_disagreement(job, $sformatf(
                      "model spends %0d, search finds %0d", model.spent(), job.solver.minimum));
    fail($sformatf("map %0d: model and search disagree", id));
  end
  class_maps[map.cls]++;
  if (job.solver.minimum >= 0) class_repairable[map.cls]++;
  else class_unrepairable[map.cls]++;
  job.op = new(1'b1, mem, map.base);
  ldr_queue.push_back(job.op);
  return job;
endfunction

// Summarize the geometry table, so that the edge cases can be seen in the log
function automatic void print_geometry();
  int unsigned by_mux[4] = '{0, 0, 0, 0};
  int unsigned by_spares[3][3];
  int unsigned depth_low = 16384;
  int unsigned depth_high = 0;
  int unsigned width_low = 144;
  int unsigned width_high = 0;
  int unsigned odd_depth = 0;
  string text = "";
  foreach (by_spares[r, i]) by_spares[r][i] = 0;
  for (int k = 0; k < int'(NUM_MEMS); k++) begin
    by_mux[obr_log2(GEOM[k].row_mux)]++;
    by_spares[GEOM[k].spare_rows][GEOM[k].spare_ios]++;
    if (GEOM[k].depth < depth_low) depth_low = GEOM[k].depth;
    if (GEOM[k].depth > depth_high) depth_high = GEOM[k].depth;
    if (GEOM[k].width < width_low) width_low = GEOM[k].width;
    if (GEOM[k].width > width_high) width_high = GEOM[k].width;
    if ((GEOM[k].depth & (GEOM[k].depth - 1)) != 0) odd_depth++;
  end
  foreach (by_spares[r, i]) text = {text, $sformatf(" %0d/%0d:%0d", r, i, by_spares[r][i])};
  $display("geometry: depth %0d to %0d (%0d not a power of two), width %0d to %0d", depth_low,
           depth_high, odd_depth, width_low, width_high);
  $display("geometry: row_mux 1/2/4/8: %0d %0d %0d %0d, spare rows/IOs:%s", by_mux[0], by_mux[1],
           by_mux[2], by_mux[3], text);
endfunction

task automatic run_exact();
  int unsigned maps = 20000;
  int unsigned started = 0;
  int unsigned finished = 0;
  int unsigned target = NUM_SLOTS;
  int unsigned gap_percent = 0;
  int unsigned stalls = 0;
  int unsigned records = 0;
  int unsigned written_unrepairable = 0;
  ana_job active[$];
  ana_job on_stream = null;
  bit busy[int];
  void'($value$plusargs("maps=%d", maps));
  win_permille = 40;
  print_geometry();

  while (finished < maps) begin
    // Move on the analysis whose record was taken at the edge
    bit taken = fs_valid && fs_ready;
    if (fs_valid && !fs_ready) stalls++;
    idle(1);
    if (taken) begin
      on_stream.next++;
      records++;
      if (on_stream.next > on_stream.map.record_addr.size()) on_stream.stage = STAGE_WRITE;
      on_stream = null;
    end

    // Preload, read back and retire
    for (int i = active.size() - 1; i >= 0; i--) begin
      ana_job job = active[i];
      if (job.stage == STAGE_PRELOAD && job.op.done) begin
        ref_model.preload(job.map.mem, job.map.base);
        job.stage = STAGE_STREAM;
      end else if (job.stage == STAGE_WRITE && job.written) begin
        job.op = new(1'b0, job.map.mem);
        ldr_queue.push_back(job.op);
        job.stage = STAGE_READBACK;
      end else if (job.stage == STAGE_READBACK && job.op.done) begin
        if (job.op.rdata != ref_model.table_rows[job.map.mem]) begin
          list_disagreement(job, "read back through the loader port differs from the model");
          fail($sformatf("map %0d: read back differs", job.map.id));
        end
        if (job.observed.state == OBR_STATE_UNREPAIRABLE) written_unrepairable++;
        busy.delete(job.map.mem);
        jobs.delete(job.map.id);
        active.delete(i);
        finished++;
        if (finished % 2000 == 0)
          $display(
              "exact: %0d maps, %0d records, %0d errors, cycle %0d",
              finished,
              records,
              errors,
              cycle
          );
      end
    end

    // Start analyses up to the target, changing the mix now and then
    if (started < maps && active.size() < target) begin
      ana_job job;
      if (started % 300 == 0) begin
        target = 1 + prng.below(NUM_SLOTS);
        case (prng.below(
            3
        ))
          0: gap_percent = 0;
          1: gap_percent = 10;
          default: gap_percent = 50;
        endcase
      end
      job = new_job(int'(started), busy);
      busy[job.map.mem] = 1'b1;
      jobs[job.map.id] = job;
      active.push_back(job);
      started++;
    end

    // Next record, held while not taken
    if (on_stream == null) begin
      logic ready_before = fs_ready;
      ana_job ready_jobs[$];
      foreach (active[i]) if (active[i].stage == STAGE_STREAM) ready_jobs.push_back(active[i]);
      if (ready_jobs.size() == 0 || prng.below(100) < gap_percent) begin
        fs_valid = 1'b0;
      end else begin
        ana_job job = ready_jobs[prng.below(ready_jobs.size())];
        int count = job.map.record_addr.size();
        on_stream = job;
        fs_valid = 1'b1;
        fs_mem = OBR_MEM_W'(job.map.mem);
        fs_tag = job.map.id;
        if (job.next < 0) begin
          fs_kind = OBR_REC_BEGIN;
          fs_addr = OBR_ADDR_W'(prng.next());
          fs_mask = MAX_W'(prng.word(MAX_W));
        end else if (job.next < count) begin
          fs_kind = OBR_REC_FAIL;
          fs_addr = OBR_ADDR_W'(job.map.record_addr[job.next]);
          fs_mask = MAX_W'(job.map.record_mask[job.next]);
        end else begin
          fs_kind = OBR_REC_END;
          fs_addr = OBR_ADDR_W'(prng.next());
          fs_mask = MAX_W'(prng.word(MAX_W));
        end
      end
      check_ready_steady(ready_before);
    end
  end
  win_permille = 0;
  settle("exact drain", 20);

  // Report by class
  for (int c = 0; c < CLASS_COUNT; c++) begin
    $display("class %-8s maps %5d repairable %5d unrepairable %5d disagreements %0d", class_name(c
             ), class_maps[c], class_repairable[c], class_unrepairable[c], class_wrong[c]);
  end
  $display("exact: %0d maps, %0d records, %0d window reads, %0d unrepairable written", finished,
           records, win_reads, written_unrepairable);
  $display("exact: %0d stall cycles with a record waiting, %0d disagreements", stalls, listed);
  $display("exact: table port met by a window read: window first %0d, analyzer first %0d",
           window_first, analyzer_first);
  if (records_taken != records)
    fail($sformatf("monitor saw %0d records, driver sent %0d", records_taken, records));
endtask
