// Spares of a table row at BEGIN

class ana_spares;
  int unsigned rows;
  int unsigned row_shift;
  int free_rows[$];
  int free_ios[$];
  int pre_rows[$];
  int pre_ios[$];

  function new(obr_geom_t geom, obr_row_t base);
    int highest;
    rows = obr_rows(geom);
    row_shift = obr_log2(geom.row_mux);

    // Split the spare rows
    highest = -1;
    for (int i = 0; i < int'(geom.spare_rows); i++) if (base.row[i].en) highest = i;
    for (int i = 0; i < int'(geom.spare_rows); i++) begin
      if (i > highest) free_rows.push_back(i);
      else if (base.row[i].en && !base.row[i].in_mem) pre_rows.push_back(int'(base.row[i].addr));
    end

    // Split the spare IOs
    highest = -1;
    for (int i = 0; i < int'(geom.spare_ios); i++) if (base.io[i].en) highest = i;
    for (int i = 0; i < int'(geom.spare_ios); i++) begin
      if (i > highest) free_ios.push_back(i);
      else if (base.io[i].en && !base.io[i].in_mem) pre_ios.push_back(int'(base.io[i].addr[7:0]));
    end
  endfunction

  function word_t pre_io_mask();
    word_t mask = '0;
    foreach (pre_ios[i]) mask[pre_ios[i]] = 1'b1;
    return mask;
  endfunction

  function bit row_is_pre(int row);
    foreach (pre_rows[i]) if (pre_rows[i] == row) return 1'b1;
    return 1'b0;
  endfunction
endclass

// State of a written row
function automatic obr_state_e ana_row_state(obr_row_t row);
  bit any_enabled = 1'b0;
  bit any_pending = 1'b0;
  for (int i = 0; i < OBR_MAX_SPARES; i++) begin
    if (row.row[i].en) any_enabled = 1'b1;
    if (row.io[i].en) any_enabled = 1'b1;
    if (row.row[i].en && !row.row[i].in_mem) any_pending = 1'b1;
    if (row.io[i].en && !row.io[i].in_mem) any_pending = 1'b1;
  end
  if (any_pending) return OBR_STATE_PENDING;
  if (any_enabled) return OBR_STATE_LOADED;
  return OBR_STATE_CLEAN;
endfunction
