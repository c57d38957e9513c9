// Reference analysis of one memory, six allocation orders

class ana_slot_model;
  static const string ORDERS  [6]      = '{"RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"};

  obr_geom_t          geom;
  obr_row_t           base;
  ana_spares          spares;
  int                 position[6];
  bit                 failed  [6];
  int                 rows    [6] [$];
  int                 ios     [6] [$];

  function new(obr_geom_t geom, obr_row_t base);
    this.geom = geom;
    this.base = base;
    spares = new(geom, base);
    foreach (position[s]) begin
      position[s] = 0;
      failed[s]   = 1'b0;
    end
  endfunction

  function bit row_taken(int order, int row);
    if (spares.row_is_pre(row)) return 1'b1;
    foreach (rows[order][i]) if (rows[order][i] == row) return 1'b1;
    return 1'b0;
  endfunction

  // Apply one FAIL record to every order still alive
  function void fail(int addr, word_t mask);
    int row = addr >> spares.row_shift;
    for (int s = 0; s < 6; s++) begin
      word_t left;
      if (failed[s]) continue;
      if (row_taken(s, row)) continue;
      left = mask & ~spares.pre_io_mask();
      foreach (ios[s][i]) left[ios[s][i]] = 1'b0;
      while (left != '0) begin
        byte letter;
        if (position[s] == 4) begin
          failed[s] = 1'b1;
          break;
        end
        letter = ORDERS[s][position[s]];
        position[s]++;
        if (letter == "R") begin
          if (rows[s].size() >= spares.free_rows.size()) begin
            failed[s] = 1'b1;
            break;
          end
          rows[s].push_back(row);
          left = '0;
        end else begin
          int lowest = 0;
          if (ios[s].size() >= spares.free_ios.size()) begin
            failed[s] = 1'b1;
            break;
          end
          while (!left[lowest]) lowest++;
          ios[s].push_back(lowest);
          left[lowest] = 1'b0;
        end
      end
    end
  endfunction

  // Chosen order, -1 when every order failed
  function int best();
    int choice = -1;
    for (int s = 0; s < 6; s++) begin
      if (failed[s]) continue;
      if (choice < 0 || rows[s].size() + ios[s].size() < rows[choice].size() + ios[choice].size())
        choice = s;
    end
    return choice;
  endfunction

  function int spent();
    int choice = best();
    return choice < 0 ? -1 : rows[choice].size() + ios[choice].size();
  endfunction

  // Row written at END
  function obr_row_t result();
    obr_row_t row = base;
    int choice = best();
    if (choice < 0) begin
      row.state = OBR_STATE_UNREPAIRABLE;
      return row;
    end
    foreach (rows[choice][i]) begin
      row.row[spares.free_rows[i]] = '{
          fused: 1'b0,
          in_mem: 1'b0,
          addr: rows[choice][i],
          en: 1'b1
      };
    end
    foreach (ios[choice][i]) begin
      row.io[spares.free_ios[i]] = '{fused: 1'b0, in_mem: 1'b0, addr: ios[choice][i], en: 1'b1};
    end
    row.state = ana_row_state(row);
    return row;
  endfunction
endclass
