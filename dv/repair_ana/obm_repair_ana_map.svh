// Preloaded row and fault map of one analysis

class ana_map;
  int        id;
  int        mem;
  obr_geom_t geom;
  obr_row_t  base;
  int        cls;
  word_t     cells[int];
  int        record_addr[$];
  word_t     record_mask[$];
  int        rows;
  ana_spares spares;

  function new(int id, int mem, obr_geom_t geom);
    this.id = id;
    this.mem = mem;
    this.geom = geom;
    rows = obr_rows(geom);
  endfunction

  function word_t width_mask();
    return (word_t'(1) << geom.width) - 1;
  endfunction

  function void add_cell(int addr, int bit_index);
    if (!cells.exists(addr)) cells[addr] = '0;
    cells[addr][bit_index] = 1'b1;
  endfunction

  function void add_word(int addr, word_t mask);
    if (mask == '0) return;
    if (!cells.exists(addr)) cells[addr] = '0;
    cells[addr] |= mask;
  endfunction

  // Spares of one kind in index order, some in the memory and some pending
  function void draw_kind(obm_tb_prng prng, int count, int limit, bit is_row);
    obr_spare_t entry;
    int used = prng.chance(50) ? 0 : prng.below(count + 1);
    bit hole = count == 2 && used == 2 && prng.chance(8);
    for (int i = 0; i < OBR_MAX_SPARES; i++) begin
      entry = '0;
      if (i < used && !(hole && i == 0)) begin
        entry.en = 1'b1;
        entry.in_mem = prng.chance(50);
        entry.fused = prng.chance(40);
        entry.addr = OBR_ADDR_W'(prng.below(limit));

        // Replace a spare that itself fails now and then
        if (i > 0 && prng.chance(25)) entry.addr = is_row ? base.row[0].addr : base.io[0].addr;
      end else if (prng.chance(10)) begin
        entry.addr   = OBR_ADDR_W'(prng.next());
        entry.in_mem = prng.chance(50);
        entry.fused  = prng.chance(50);
      end
      if (is_row) base.row[i] = entry;
      else base.io[i] = entry;
    end
  endfunction

  function void draw_base(obm_tb_prng prng);
    base = '0;
    draw_kind(prng, geom.spare_rows, rows, 1'b1);
    draw_kind(prng, geom.spare_ios, geom.width, 1'b0);
    base.state = obr_state_e'(prng.below(5));
    spares = new(geom, base);
  endfunction

  // Fault shapes
  function void add_row(obm_tb_prng prng, int row, bit thin);
    int first = row * geom.row_mux;
    if (thin) begin
      add_cell(first + prng.below(geom.row_mux), prng.below(geom.width));
      return;
    end
    for (int a = first; a < first + int'(geom.row_mux); a++) begin
      if (prng.chance(50)) add_word(a, width_mask());
      else add_word(a, prng.word(geom.width) & prng.word(geom.width));
    end
  endfunction

  function void add_io(obm_tb_prng prng, int bit_index, bit thin);
    int first = 0;
    int length = geom.depth;
    if (thin) length = 1 + prng.below(2 * geom.row_mux);
    else if (geom.depth > 512) length = 32 + prng.below(225);
    first = prng.below(geom.depth - length + 1);
    for (int a = first; a < first + length; a++) add_cell(a, bit_index);
  endfunction

  function void add_cluster(obm_tb_prng prng, int height, int span);
    int row = prng.below(rows - height + 1);
    int io = prng.below(geom.width - span + 1);
    word_t mask;
    for (int r = row; r < row + height; r++) begin
      int hits = 0;
      for (int w = 0; w < int'(geom.row_mux); w++) begin
        if (hits > 0 && !prng.chance(60)) continue;
        mask = '0;
        for (int b = io; b < io + span; b++) if (prng.chance(70)) mask[b] = 1'b1;
        if (mask == '0) mask[io] = 1'b1;
        add_word(r * geom.row_mux + w, mask);
        hits++;
      end
    end
  endfunction

  function void add_scatter(obm_tb_prng prng, int count);
    repeat (count) add_cell(prng.below(geom.depth), prng.below(geom.width));
  endfunction

  // Fault map near the edge of repairability
  function void draw_faults(obm_tb_prng prng, int cls);
    int free_rows = spares.free_rows.size();
    int free_ios = spares.free_ios.size();
    int budget = free_rows + free_ios;
    int count;
    this.cls = cls;
    case (cls)
      CLASS_ROW: begin
        count = free_rows + prng.below(2);
        if (count == 0) count = 1;
        for (int k = 0; k < count; k++) add_row(prng, prng.below(rows), prng.chance(25));
      end
      CLASS_IO: begin
        count = free_ios + prng.below(2);
        if (count == 0) count = 1;
        for (int k = 0; k < count; k++) add_io(prng, prng.below(geom.width), prng.chance(25));
      end
      CLASS_CLUSTER: begin
        add_cluster(prng, 1 + prng.below(free_rows + 1), 1 + prng.below(free_ios + 1));
        if (prng.chance(30)) add_cluster(prng, 1, 1 + prng.below(2));
      end
      CLASS_SCATTER: begin
        count = budget + prng.below(3) - 1;
        if (count <= 0) count = 1;
        add_scatter(prng, count);
      end
      CLASS_MIX: begin
        if (prng.chance(50)) add_row(prng, prng.below(rows), prng.chance(20));
        else add_io(prng, prng.below(geom.width), prng.chance(20));
        if (prng.chance(30)) add_cluster(prng, 1 + prng.below(2), 1 + prng.below(2));
        add_scatter(prng, prng.below(budget + 1));
      end
      CLASS_SPARE: begin
        // Fail on the rows and IOs that the spares already name
        for (int i = 0; i < OBR_MAX_SPARES; i++) begin
          if (i < int'(geom.spare_rows) && base.row[i].en && prng.chance(70))
            add_row(prng, base.row[i].addr, prng.chance(50));
          if (i < int'(geom.spare_ios) && base.io[i].en && prng.chance(70))
            add_io(prng, base.io[i].addr[7:0], prng.chance(50));
        end
        add_scatter(prng, prng.below(budget + 2));
      end
      default: ;
    endcase
  endfunction

  // FAIL records: one or more per failing word, a few repeated, in random order
  function void draw_records(obm_tb_prng prng);
    foreach (cells[addr]) begin
      int pieces = prng.chance(75) ? 1 : 2 + prng.below(2);
      word_t part[3];
      foreach (part[p]) part[p] = '0;
      for (int b = 0; b < int'(geom.width); b++) begin
        if (cells[addr][b]) part[prng.below(pieces)][b] = 1'b1;
      end
      for (int p = 0; p < pieces; p++) begin
        record_addr.push_back(addr);
        record_mask.push_back(part[p]);
      end
      if (prng.chance(3)) begin
        record_addr.push_back(addr);
        record_mask.push_back(cells[addr]);
      end
    end
    if (prng.chance(3)) begin
      record_addr.push_back(prng.below(geom.depth));
      record_mask.push_back('0);
    end
    for (int i = record_addr.size() - 1; i > 0; i--) begin
      int j = prng.below(i + 1);
      int addr = record_addr[i];
      word_t mask = record_mask[i];
      record_addr[i] = record_addr[j];
      record_mask[i] = record_mask[j];
      record_addr[j] = addr;
      record_mask[j] = mask;
    end
  endfunction

  function void draw(obm_tb_prng prng, int cls);
    draw_base(prng);
    draw_faults(prng, cls);
    draw_records(prng);
  endfunction

  // Class drawn by weight
  static function int draw_class(obm_tb_prng prng);
    int pick = prng.below(100);
    if (pick < 18) return CLASS_ROW;
    if (pick < 34) return CLASS_IO;
    if (pick < 52) return CLASS_CLUSTER;
    if (pick < 72) return CLASS_SCATTER;
    if (pick < 88) return CLASS_MIX;
    if (pick < 97) return CLASS_SPARE;
    return CLASS_NONE;
  endfunction
endclass
