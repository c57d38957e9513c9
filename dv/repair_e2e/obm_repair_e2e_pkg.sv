// Repair end-to-end builds, faults and predictor

package obm_repair_e2e_pkg;
  import obm_repair_pkg::*;

  localparam int unsigned E2E_MEMS = 8;
  localparam int unsigned E2E_W = OBR_MAX_WIDTH;
  localparam int unsigned E2E_FUSE_WORDS = 64;

  typedef bit [E2E_W-1:0] mask_t;

  // Mixed geometries of the end-to-end builds
  localparam obr_geom_table_t E2E_GEOM = '{
      0: '{depth: 256, width: 32, row_mux: 4, spare_rows: 2, spare_ios: 2},
      1: '{depth: 128, width: 16, row_mux: 2, spare_rows: 1, spare_ios: 2},
      2: '{depth: 512, width: 8, row_mux: 8, spare_rows: 2, spare_ios: 1},
      3: '{depth: 64, width: 72, row_mux: 1, spare_rows: 2, spare_ios: 2},
      4: '{depth: 256, width: 20, row_mux: 4, spare_rows: 0, spare_ios: 2},
      5: '{depth: 128, width: 40, row_mux: 2, spare_rows: 2, spare_ios: 0},
      6: '{depth: 64, width: 144, row_mux: 1, spare_rows: 1, spare_ios: 1},
      7: '{depth: 256, width: 12, row_mux: 4, spare_rows: 2, spare_ios: 2},
      default: OBR_DEFAULT_GEOM_ENTRY
  };

  // Stuck cells of the SRAM models
  typedef enum int {
    REGION_MAIN,
    REGION_ROW,
    REGION_IO
  } region_e;

  typedef struct {
    int unsigned mem;
    region_e     region;
    int unsigned index;
    int unsigned word;
    int unsigned bitpos;
    bit          value;
  } stuck_t;

  // Fail stream record
  typedef struct {
    bit [1:0]    kind;
    int unsigned mem;
    int unsigned addr;
    mask_t       mask;
    int unsigned gap;
  } record_t;

  // Sub-analyzer orders
  localparam string ORDERS[6] = '{"RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"};

  // Stuck cells and the predicted block state. Class methods are kept as functions of their
  // own, where package functions would be inlined at every call.
  class obm_repair_predictor;
    stuck_t stuck_list[$];
    int unsigned stuck_version = 0;

    // Add a stuck cell; word is the row-local word for a spare row, the word address otherwise
    function void add_stuck(int unsigned mem, region_e region, int unsigned index,
                            int unsigned word, int unsigned bitpos, bit value);
      stuck_t stuck;
      stuck.mem = mem;
      stuck.region = region;
      stuck.index = index;
      stuck.word = word;
      stuck.bitpos = bitpos;
      stuck.value = value;
      stuck_list.push_back(stuck);
      stuck_version++;
    endfunction

    // One bit stuck in the first words of a memory
    function void add_stuck_column(int unsigned mem, int unsigned bitpos, int unsigned words,
                                   bit value);
      for (int unsigned word = 0; word < words; word++) begin
        add_stuck(mem, REGION_MAIN, 0, word, bitpos, value);
      end
    endfunction

    function void clear_stuck();
      stuck_list.delete();
      stuck_version++;
    endfunction


    // Predicted block state
    obr_row_t           exp_row           [      E2E_MEMS];
    bit                 seg_loaded        [      E2E_MEMS];
    obr_row_t           seg_image         [      E2E_MEMS];
    bit          [31:0] exp_fuse          [E2E_FUSE_WORDS];
    int unsigned        exp_fuse_next;
    int unsigned        exp_analyses;
    int unsigned        exp_unrepairable;
    int unsigned        exp_stream_errors;
    int unsigned        exp_records;
    int unsigned        exp_chain_loads;
    bit          [31:0] exp_err;
    bit          [ 5:0] exp_irq;
    int unsigned        num_slots;
    bit                 program_stopped;

    // Open analysis slots of the predictor
    typedef struct {
      int unsigned mem;
      obr_row_t    row;
      int unsigned addrs[$];
      mask_t       masks[$];
    } slot_t;

    slot_t slots[$];

    function int unsigned log2_of(int unsigned value);
      return obr_log2(value);
    endfunction

    function void reset_counters();
      exp_analyses = 0;
      exp_unrepairable = 0;
      exp_stream_errors = 0;
      exp_records = 0;
      exp_chain_loads = 0;
      exp_err = '0;
      exp_irq = '0;
      slots.delete();
    endfunction

    // Start a predictor for a cold chip with blank fuses
    function void predict_init(int unsigned slot_count);
      num_slots = slot_count;
      for (int k = 0; k < E2E_MEMS; k++) begin
        exp_row[k] = '0;
        seg_loaded[k] = 1'b0;
        seg_image[k] = '0;
      end
      for (int w = 0; w < E2E_FUSE_WORDS; w++) exp_fuse[w] = '0;
      exp_fuse_next = 0;
      reset_counters();
    endfunction

    // Spare state as a window word
    function bit [31:0] spare_word(obr_spare_t spare);
      return {spare.en, spare.in_mem, spare.fused, 15'd0, spare.addr};
    endfunction

    function bit [31:0] window_word(int unsigned mem, int unsigned offset);
      return row_word(exp_row[mem], offset);
    endfunction

    function bit [31:0] row_word(obr_row_t row, int unsigned offset);
      case (offset)
        0: return {29'd0, row.state};
        4: return spare_word(row.row[0]);
        8: return spare_word(row.row[1]);
        12: return spare_word(row.io[0]);
        default: return spare_word(row.io[1]);
      endcase
    endfunction

    function string row_text(obr_row_t row);
      return $sformatf(
          "state %0d row0 %0d/%0d row1 %0d/%0d io0 %0d/%0d io1 %0d/%0d",
          row.state,
          row.row[0].en,
          row.row[0].addr,
          row.row[1].en,
          row.row[1].addr,
          row.io[0].en,
          row.io[0].addr,
          row.io[1].en,
          row.io[1].addr
      );
    endfunction

    // Row state from its spares
    function obr_state_e state_of(obr_row_t row, int unsigned mem);
      bit any_enabled = 1'b0;
      bit any_pending = 1'b0;
      for (int i = 0; i < E2E_GEOM[mem].spare_rows; i++) begin
        if (row.row[i].en) any_enabled = 1'b1;
        if (row.row[i].en && !row.row[i].in_mem) any_pending = 1'b1;
      end
      for (int i = 0; i < E2E_GEOM[mem].spare_ios; i++) begin
        if (row.io[i].en) any_enabled = 1'b1;
        if (row.io[i].en && !row.io[i].in_mem) any_pending = 1'b1;
      end
      if (any_pending) return OBR_STATE_PENDING;
      if (any_enabled) return OBR_STATE_LOADED;
      return OBR_STATE_CLEAN;
    endfunction

    // Analysis of one memory over its FAIL records

    function obr_row_t analyze(int unsigned mem, obr_row_t row, int unsigned addrs[$],
                               mask_t masks[$], output bit unrepairable);
      obr_geom_t geom = E2E_GEOM[mem];
      int unsigned shift = log2_of(geom.row_mux);
      int row_top = -1;
      int io_top = -1;
      bit row_pre[2];
      bit io_pre[2];
      int best = -1;
      int best_count = 0;
      int alloc_rows[6][$];
      int alloc_ios[6][$];
      int row_value[6][2];
      int io_value[6][2];
      obr_row_t result = row;

      // Split the old spares
      for (int i = 0; i < geom.spare_rows; i++) if (row.row[i].en) row_top = i;
      for (int i = 0; i < geom.spare_ios; i++) if (row.io[i].en) io_top = i;
      for (int i = 0; i < 2; i++) begin
        row_pre[i] = i < geom.spare_rows && row.row[i].en && !row.row[i].in_mem;
        io_pre[i]  = i < geom.spare_ios && row.io[i].en && !row.io[i].in_mem;
      end

      // Run the six sub-analyzers
      for (int order = 0; order < 6; order++) begin
        int position = 0;
        bit failed = 1'b0;
        int next_row = row_top + 1;
        int next_io = io_top + 1;
        for (int r = 0; r < addrs.size() && !failed; r++) begin
          int unsigned record_row = addrs[r] >> shift;
          mask_t left = masks[r];
          bit covered = 1'b0;
          for (int i = 0; i < 2; i++) begin
            if (row_pre[i] && row.row[i].addr == record_row) covered = 1'b1;
          end
          foreach (alloc_rows[order][j]) begin
            if (row_value[order][alloc_rows[order][j]] == record_row) covered = 1'b1;
          end
          if (covered) continue;
          for (int i = 0; i < 2; i++) begin
            if (io_pre[i] && row.io[i].addr < E2E_W) left[row.io[i].addr] = 1'b0;
          end
          foreach (alloc_ios[order][j]) left[io_value[order][alloc_ios[order][j]]] = 1'b0;
          while (left != '0 && !failed) begin
            byte letter;
            if (position >= 4) begin
              failed = 1'b1;
              break;
            end
            letter = ORDERS[order][position];
            position++;
            if (letter == "R") begin
              if (next_row >= int'(geom.spare_rows)) begin
                failed = 1'b1;
                break;
              end
              alloc_rows[order].push_back(next_row);
              row_value[order][next_row] = record_row;
              next_row++;
              break;
            end else begin
              int lowest = 0;
              if (next_io >= int'(geom.spare_ios)) begin
                failed = 1'b1;
                break;
              end
              while (!left[lowest]) lowest++;
              alloc_ios[order].push_back(next_io);
              io_value[order][next_io] = lowest;
              next_io++;
              left[lowest] = 1'b0;
            end
          end
        end
        if (!failed) begin
          int count = alloc_rows[order].size() + alloc_ios[order].size();
          if (best < 0 || count < best_count) begin
            best = order;
            best_count = count;
          end
        end
      end

      // Write the best result back
      unrepairable = best < 0;
      if (unrepairable) begin
        result.state = OBR_STATE_UNREPAIRABLE;
        return result;
      end
      foreach (alloc_rows[best][j]) begin
        int index = alloc_rows[best][j];
        result.row[index] = '0;
        result.row[index].en = 1'b1;
        result.row[index].addr = OBR_ADDR_W'(row_value[best][index]);
      end
      foreach (alloc_ios[best][j]) begin
        int index = alloc_ios[best][j];
        result.io[index] = '0;
        result.io[index].en = 1'b1;
        result.io[index].addr = OBR_ADDR_W'(io_value[best][index]);
      end
      result.state = state_of(result, mem);
      return result;
    endfunction

    // Stream error of a record as the block must judge it
    function int find_slot(int unsigned mem);
      foreach (slots[i]) if (slots[i].mem == mem) return i;
      return -1;
    endfunction

    function void stream_error(int unsigned bitpos);
      exp_err[bitpos] = 1'b1;
      exp_irq[OBR_IRQ_STREAM] = 1'b1;
      exp_stream_errors++;
    endfunction

    // Apply one taken record, in the order the block took them
    function void predict_record(record_t record);
      int slot;
      bit range_error = record.kind == 2'd3 || record.mem >= E2E_MEMS;
      if (!range_error && record.kind == 2'd1) begin
        if (record.addr >= E2E_GEOM[record.mem].depth) range_error = 1'b1;
        for (int b = E2E_GEOM[record.mem].width; b < E2E_W; b++) begin
          if (record.mask[b]) range_error = 1'b1;
        end
      end
      if (range_error) begin
        stream_error(3);
        return;
      end
      slot = find_slot(record.mem);
      case (record.kind)
        2'd0: begin
          slot_t opened;
          if (slot >= 0) begin
            stream_error(0);
            return;
          end
          if (slots.size() >= num_slots) begin
            stream_error(1);
            return;
          end
          opened.mem = record.mem;
          opened.row = exp_row[record.mem];
          slots.push_back(opened);
        end
        2'd1: begin
          if (slot < 0) begin
            stream_error(2);
            return;
          end
          slots[slot].addrs.push_back(record.addr);
          slots[slot].masks.push_back(record.mask);
        end
        default: begin
          bit unrepairable;
          if (slot < 0) begin
            stream_error(2);
            return;
          end
          exp_row[record.mem] = analyze(record.mem, slots[slot].row, slots[slot].addrs,
                                        slots[slot].masks, unrepairable);
          exp_analyses++;
          if (unrepairable) begin
            exp_unrepairable++;
            exp_irq[OBR_IRQ_UNREPAIRABLE] = 1'b1;
          end
          slots.delete(slot);
        end
      endcase
    endfunction

    // Chain image of the table into the segments
    function void load_segments();
      for (int k = 0; k < E2E_MEMS; k++) begin
        seg_loaded[k] = 1'b1;
        seg_image[k]  = exp_row[k];
      end
    endfunction

    function void predict_chain_load();
      load_segments();
      for (int k = 0; k < E2E_MEMS; k++) begin
        for (int i = 0; i < 2; i++) begin
          if (exp_row[k].row[i].en) exp_row[k].row[i].in_mem = 1'b1;
          if (exp_row[k].io[i].en) exp_row[k].io[i].in_mem = 1'b1;
        end
        if (exp_row[k].state == OBR_STATE_PENDING) exp_row[k].state = OBR_STATE_LOADED;
      end
      exp_chain_loads++;
      exp_irq[OBR_IRQ_DONE] = 1'b1;
    endfunction

    // Fuse word of one record
    function bit [31:0] encode(bit [1:0] kind, int unsigned mem, int unsigned index,
                               int unsigned addr);
      bit [23:0] data = {OBR_ADDR_W'(addr), 1'(index), OBR_MEM_W'(mem), kind};
      bit [4:0] check = '0;
      int unsigned data_bit = 0;
      for (int unsigned position = 1; position <= 29; position++) begin
        if ((position & (position - 1)) == 0) continue;
        for (int i = 0; i < 5; i++) begin
          if (position[i]) check[i] ^= data[data_bit];
        end
        data_bit++;
      end
      return {2'b11, ^data ^ ^check, check, data};
    endfunction

    function obr_spare_t program_spare(int unsigned mem, bit [1:0] kind, int unsigned index,
                                       obr_spare_t spare);
      if (program_stopped || !spare.en || !spare.in_mem || spare.fused) return spare;

      // Stop on a full array
      if (exp_fuse_next >= E2E_FUSE_WORDS) begin
        exp_err[16] = 1'b1;
        exp_irq[OBR_IRQ_PROGRAM] = 1'b1;
        program_stopped = 1'b1;
        return spare;
      end

      // Step past a word that is not blank and stop
      if (exp_fuse[exp_fuse_next] != '0) begin
        exp_fuse_next++;
        exp_err[17] = 1'b1;
        exp_irq[OBR_IRQ_PROGRAM] = 1'b1;
        program_stopped = 1'b1;
        return spare;
      end

      exp_fuse[exp_fuse_next] = encode(kind, mem, index, spare.addr);
      exp_fuse_next++;
      exp_records++;
      spare.fused = 1'b1;
      return spare;
    endfunction

    function void predict_program();
      program_stopped = 1'b0;
      for (int k = 0; k < E2E_MEMS; k++) begin
        for (int i = 0; i < E2E_GEOM[k].spare_rows; i++) begin
          exp_row[k].row[i] = program_spare(k, OBR_KIND_ROW, i, exp_row[k].row[i]);
        end
        for (int i = 0; i < E2E_GEOM[k].spare_ios; i++) begin
          exp_row[k].io[i] = program_spare(k, OBR_KIND_IO, i, exp_row[k].io[i]);
        end
      end
      exp_irq[OBR_IRQ_DONE] = 1'b1;
    endfunction

    // Boot after a block reset, with every chain check passing and clean fuse words
    function void predict_boot();
      bit taken_from_segment[E2E_MEMS][4];
      reset_counters();

      // Pass 1 from the segments
      for (int k = 0; k < E2E_MEMS; k++) begin
        exp_row[k] = '0;
        for (int i = 0; i < 4; i++) taken_from_segment[k][i] = 1'b0;
        if (!seg_loaded[k]) continue;
        for (int i = 0; i < E2E_GEOM[k].spare_rows; i++) begin
          if (seg_image[k].row[i].en) begin
            exp_row[k].row[i].en = 1'b1;
            exp_row[k].row[i].addr = seg_image[k].row[i].addr;
            exp_row[k].row[i].in_mem = 1'b1;
            taken_from_segment[k][i] = 1'b1;
          end
        end
        for (int i = 0; i < E2E_GEOM[k].spare_ios; i++) begin
          if (seg_image[k].io[i].en) begin
            exp_row[k].io[i].en = 1'b1;
            exp_row[k].io[i].addr = seg_image[k].io[i].addr;
            exp_row[k].io[i].in_mem = 1'b1;
            taken_from_segment[k][2+i] = 1'b1;
          end
        end
      end

      // Fuse records in word order
      exp_fuse_next = 0;
      for (int w = 0; w < E2E_FUSE_WORDS; w++) begin
        bit [31:0] word = exp_fuse[w];
        int unsigned kind = word[1:0];
        int unsigned mem = word[8:2];
        int unsigned index = word[9];
        int unsigned addr = word[23:10];
        int unsigned slot;
        obr_spare_t spare;
        if (word == '0) continue;
        exp_fuse_next = w + 1;
        if (word[31:30] == 2'b00) continue;
        if (kind != 1 && kind != 2) continue;
        if (mem >= E2E_MEMS) continue;
        if (kind == 1 && (index >= E2E_GEOM[mem].spare_rows || addr >= obr_rows(E2E_GEOM[mem])))
          continue;
        if (kind == 2 && (index >= E2E_GEOM[mem].spare_ios || addr >= E2E_GEOM[mem].width))
          continue;
        slot  = kind == 1 ? index : 2 + index;
        spare = kind == 1 ? exp_row[mem].row[index] : exp_row[mem].io[index];
        if (taken_from_segment[mem][slot]) begin
          spare.fused = spare.addr == addr;
        end else begin
          spare.en = 1'b1;
          spare.addr = OBR_ADDR_W'(addr);
          spare.in_mem = 1'b0;
          spare.fused = 1'b1;
        end
        if (kind == 1) exp_row[mem].row[index] = spare;
        else exp_row[mem].io[index] = spare;
      end

      // Pass 2 and the update
      load_segments();
      for (int k = 0; k < E2E_MEMS; k++) begin
        bit any_enabled = 1'b0;
        for (int i = 0; i < 2; i++) begin
          if (exp_row[k].row[i].en) begin
            exp_row[k].row[i].in_mem = 1'b1;
            any_enabled = 1'b1;
          end
          if (exp_row[k].io[i].en) begin
            exp_row[k].io[i].in_mem = 1'b1;
            any_enabled = 1'b1;
          end
        end
        exp_row[k].state = any_enabled ? OBR_STATE_LOADED : OBR_STATE_NOT_ANALYZED;
      end
      exp_chain_loads = 1;
      exp_irq[OBR_IRQ_DONE] = 1'b1;
    endfunction

    // Segment power-on reset
    function void predict_segment_reset();
      for (int k = 0; k < E2E_MEMS; k++) begin
        seg_loaded[k] = 1'b0;
        seg_image[k]  = '0;
      end
    endfunction
  endclass

  obm_repair_predictor pred = new();
endpackage
