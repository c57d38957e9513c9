// Exhaustive repair search

class ana_solver;
  ana_spares spares;
  int        left_rows [$];
  word_t     left_masks[$];
  int        io_list   [$];
  int        minimum;

  // Collect the fails that no pending spare covers, by physical row
  function new(obr_geom_t geom, obr_row_t base, const ref word_t cells[int]);
    word_t by_row[int];
    word_t all_ios = '0;
    word_t pre_mask;
    spares   = new(geom, base);
    pre_mask = spares.pre_io_mask();
    foreach (cells[addr]) begin
      int row = addr >> spares.row_shift;
      word_t left = cells[addr] & ~pre_mask;
      if (left == '0 || spares.row_is_pre(row)) continue;
      if (by_row.exists(row)) by_row[row] |= left;
      else by_row[row] = left;
    end
    foreach (by_row[row]) begin
      left_rows.push_back(row);
      left_masks.push_back(by_row[row]);
      all_ios |= by_row[row];
    end
    for (int b = 0; b < OBR_MAX_WIDTH; b++) if (all_ios[b]) io_list.push_back(b);
    minimum = search();
  endfunction

  // Rows that an IO set leaves uncovered, stopping past the free spare rows
  function int rows_needed(word_t io_set);
    int count = 0;
    foreach (left_masks[i]) begin
      if ((left_masks[i] & ~io_set) != '0) begin
        count++;
        if (count > spares.free_rows.size()) return count;
      end
    end
    return count;
  endfunction

  // Try every set of free IOs over the failing IOs. A given IO set leaves a fixed set of rows
  // uncovered, and every one of them needs a spare row, so that set is the only row set to try.
  function int search();
    int best = -1;
    int free_ios = spares.free_ios.size();
    int free_rows = spares.free_rows.size();
    int count;
    count = rows_needed('0);
    if (count <= free_rows) best = count;
    if (free_ios >= 1) begin
      foreach (io_list[i]) begin
        word_t io_set = '0;
        io_set[io_list[i]] = 1'b1;
        count = rows_needed(io_set);
        if (count <= free_rows && (best < 0 || count + 1 < best)) best = count + 1;
      end
    end
    if (free_ios >= 2) begin
      foreach (io_list[i]) begin
        for (int j = i + 1; j < io_list.size(); j++) begin
          word_t io_set = '0;
          io_set[io_list[i]] = 1'b1;
          io_set[io_list[j]] = 1'b1;
          count = rows_needed(io_set);
          if (count <= free_rows && (best < 0 || count + 2 < best)) best = count + 2;
        end
      end
    end
    return best;
  endfunction

  // Check a written row: only free spares added, every fail covered, and no more than needed
  function string judge(obr_row_t written);
    word_t io_set = spares.pre_io_mask();
    int row_set[$] = spares.pre_rows;
    int added = 0;
    foreach (spares.free_rows[i]) begin
      if (written.row[spares.free_rows[i]].en) begin
        row_set.push_back(int'(written.row[spares.free_rows[i]].addr));
        added++;
      end
    end
    foreach (spares.free_ios[i]) begin
      if (written.io[spares.free_ios[i]].en) begin
        io_set[written.io[spares.free_ios[i]].addr[7:0]] = 1'b1;
        added++;
      end
    end
    if (minimum < 0) begin
      if (written.state != OBR_STATE_UNREPAIRABLE) return "repaired a map with no repair";
      return "";
    end
    if (written.state == OBR_STATE_UNREPAIRABLE) return "unrepairable, but a repair exists";
    foreach (left_masks[i]) begin
      bit row_covered = 1'b0;
      foreach (row_set[r]) if (row_set[r] == left_rows[i]) row_covered = 1'b1;
      if (!row_covered && (left_masks[i] & ~io_set) != '0)
        return $sformatf("row %0d left uncovered", left_rows[i]);
    end
    if (added != minimum) return $sformatf("%0d spares added, %0d needed", added, minimum);
    return "";
  endfunction
endclass
