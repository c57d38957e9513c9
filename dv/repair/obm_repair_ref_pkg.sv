// Repair block reference model

package obm_repair_ref_pkg;
  import obm_repair_pkg::*;

  // Register offsets
  localparam int unsigned REG_ID = 'h000;
  localparam int unsigned REG_CAPS = 'h004;
  localparam int unsigned REG_FUSE_CAPS = 'h008;
  localparam int unsigned REG_CHAIN_LEN = 'h00C;
  localparam int unsigned REG_STATUS = 'h010;
  localparam int unsigned REG_CMD = 'h014;
  localparam int unsigned REG_UNLOCK = 'h018;
  localparam int unsigned REG_IRQ_STATUS = 'h01C;
  localparam int unsigned REG_IRQ_ENABLE = 'h020;
  localparam int unsigned REG_ERR_STATUS = 'h024;
  localparam int unsigned REG_FUSE_TIME0 = 'h028;
  localparam int unsigned REG_FUSE_TIME1 = 'h02C;
  localparam int unsigned REG_ANALYSES = 'h030;
  localparam int unsigned REG_UNREPAIRABLE = 'h034;
  localparam int unsigned REG_STREAM_ERRORS = 'h038;
  localparam int unsigned REG_RECORDS = 'h03C;
  localparam int unsigned REG_VERIFY_FAILS = 'h040;
  localparam int unsigned REG_CHAIN_LOADS = 'h044;
  localparam int unsigned REG_WINDOW = 'h1000;

  // Counter indices
  localparam int unsigned CNT_ANALYSES = 0;
  localparam int unsigned CNT_UNREPAIRABLE = 1;
  localparam int unsigned CNT_STREAM_ERRORS = 2;
  localparam int unsigned CNT_RECORDS = 3;
  localparam int unsigned CNT_VERIFY_FAILS = 4;
  localparam int unsigned CNT_CHAIN_LOADS = 5;

  // ERR_STATUS bits
  localparam int unsigned ERR_BEGIN_OPEN = 0;
  localparam int unsigned ERR_BEGIN_FULL = 1;
  localparam int unsigned ERR_NO_SLOT = 2;
  localparam int unsigned ERR_RANGE = 3;
  localparam int unsigned ERR_CMD_BUSY = 8;
  localparam int unsigned ERR_CMD_SLOT_OPEN = 9;
  localparam int unsigned ERR_CMD_LOCKED = 10;
  localparam int unsigned ERR_CMD_DENIED = 11;
  localparam int unsigned ERR_CMD_MULTI = 12;
  localparam int unsigned ERR_PGM_FULL = 16;
  localparam int unsigned ERR_PGM_NOT_BLANK = 17;
  localparam int unsigned ERR_PGM_DENIED = 18;
  localparam int unsigned ERR_CHAIN_PASS1 = 24;
  localparam int unsigned ERR_CHAIN_PASS2 = 25;

  // Sub-analyzer orders, letter 0 is R and 1 is C
  localparam bit [3:0] ORDERS[6] = '{4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100};

  // Fuse word read results
  typedef enum int {
    WORD_BLANK,
    WORD_UNCOMMITTED,
    WORD_UNCORRECTABLE,
    WORD_RECORD
  } word_kind_e;

  typedef struct {
    word_kind_e  kind;
    bit          corrected;
    obr_record_t record;
  } word_read_t;

  // Positions 1 to 29 that hold data bits
  function automatic int unsigned data_position(int unsigned index);
    int unsigned position = 2;
    int unsigned seen = 0;
    while (1) begin
      position++;
      if ((position & (position - 1)) == 0) continue;
      if (seen == index) return position;
      seen++;
    end
  endfunction

  function automatic bit [4:0] hamming(bit [23:0] data);
    bit [4:0] code = '0;
    for (int unsigned d = 0; d < 24; d++) begin
      if (data[d]) code ^= 5'(data_position(d));
    end
    return code;
  endfunction

  // Encode a record into a committed word
  function automatic bit [31:0] encode(obr_record_t record);
    bit [23:0] data = 24'(record);
    bit [4:0] code = hamming(data);
    bit overall = ^{data, code};
    return {2'b11, overall, code, data};
  endfunction

  // Decode a word as the loader reads it
  function automatic word_read_t decode(bit [31:0] word);
    word_read_t result;
    bit [23:0] data = word[23:0];
    bit [4:0] syndrome;
    bit parity;
    result.corrected = 1'b0;
    result.record = '0;
    if (word == '0) begin
      result.kind = WORD_BLANK;
      return result;
    end
    if (word[31:30] == 2'b00) begin
      result.kind = WORD_UNCOMMITTED;
      return result;
    end
    syndrome = hamming(data) ^ word[28:24];
    parity = ^word[29:0];
    result.kind = WORD_RECORD;
    if (parity) begin
      result.corrected = 1'b1;
      if (syndrome > 29) result.kind = WORD_UNCORRECTABLE;
      else if (syndrome != 0 && (syndrome & (syndrome - 1)) != 0) begin
        for (int unsigned d = 0; d < 24; d++) begin
          if (data_position(d) == syndrome) data[d] = ~data[d];
        end
      end
    end else if (syndrome != 0) begin
      result.kind = WORD_UNCORRECTABLE;
    end
    result.record = obr_record_t'(data);
    return result;
  endfunction

  // One analysis order
  typedef struct {
    int unsigned position;
    bit          failed;
    int unsigned rows[2];
    int unsigned row_count;
    int unsigned ios[2];
    int unsigned io_count;
  } sub_t;

  typedef struct {
    int unsigned covered_rows[$];
    int unsigned covered_ios[$];
    int unsigned free_rows[$];
    int unsigned free_ios[$];
    sub_t        subs[6];
  } slot_t;

  class obr_ref;
    // Build
    int unsigned num_mems;
    int unsigned num_slots;
    int unsigned fuse_words;
    int unsigned chain_div;
    obr_geom_t geom[];

    // Table and the memories' active stages
    obr_row_t rows[];
    bit seg_loaded[];
    obr_row_t seg_active[];

    // Fuse array and its faulty cells
    bit [31:0] fuse[];
    bit [31:0] dead[];
    bit [31:0] late[];
    int unsigned late_pulses[int unsigned];
    int unsigned pulses;

    // Registers
    bit [5:0] irq_status;
    bit [5:0] irq_enable;
    bit [31:0] err_status;
    bit [31:0] counters[6];
    bit [31:0] fuse_time0;
    bit [31:0] fuse_time1;
    int unsigned fuse_next;
    bit unlocked;
    bit ready;
    int unsigned lstate;

    // Open analyses by memory
    slot_t slots[int unsigned];

    function new(int unsigned num_mems, obr_geom_t geom_table[], int unsigned num_slots,
                 int unsigned fuse_words, int unsigned chain_div);
      this.num_mems = num_mems;
      this.num_slots = num_slots;
      this.fuse_words = fuse_words;
      this.chain_div = chain_div;
      geom = new[num_mems];
      foreach (geom[k]) geom[k] = geom_table[k];
      rows = new[num_mems];
      seg_loaded = new[num_mems];
      seg_active = new[num_mems];
      foreach (rows[k]) rows[k] = '0;
      foreach (seg_active[k]) seg_active[k] = '0;
      fuse   = new[fuse_words];
      dead   = new[fuse_words];
      late   = new[fuse_words];
      pulses = 0;
      block_reset();
    endfunction

    // Geometry
    function automatic int unsigned spares(int unsigned mem, bit io);
      return io ? geom[mem].spare_ios : geom[mem].spare_rows;
    endfunction

    function automatic int unsigned row_of(int unsigned mem, int unsigned addr);
      return addr >> obr_log2(geom[mem].row_mux);
    endfunction

    function automatic int unsigned chain_len();
      return obr_chain_len(geom_table(), num_mems);
    endfunction

    function automatic obr_geom_table_t geom_table();
      obr_geom_table_t table_out = OBR_DEFAULT_GEOM;
      foreach (geom[k]) table_out[k] = geom[k];
      return table_out;
    endfunction

    // Spare entry access, io 0 for rows and 1 for IOs
    function automatic obr_spare_t get_spare(obr_row_t row, bit io, int unsigned index);
      return io ? row.io[index] : row.row[index];
    endfunction

    function automatic void set_spare(int unsigned mem, bit io, int unsigned index,
                                      obr_spare_t spare);
      obr_row_t row = rows[mem];
      if (io) row.io[index] = spare;
      else row.row[index] = spare;
      rows[mem] = row;
    endfunction

    function automatic bit any_enabled(obr_row_t row);
      for (int unsigned i = 0; i < 2; i++) begin
        if (row.row[i].en || row.io[i].en) return 1'b1;
      end
      return 1'b0;
    endfunction

    function automatic bit any_pending(obr_row_t row);
      for (int unsigned i = 0; i < 2; i++) begin
        if ((row.row[i].en && !row.row[i].in_mem) || (row.io[i].en && !row.io[i].in_mem))
          return 1'b1;
      end
      return 1'b0;
    endfunction

    // Block reset, the table and the fuse array are not touched
    function automatic void block_reset();
      irq_status = '0;
      irq_enable = '0;
      err_status = '0;
      foreach (counters[i]) counters[i] = '0;
      fuse_time0 = 32'h0404_040C;
      fuse_time1 = 32'h0002_0040;
      fuse_next = 0;
      unlocked = 1'b0;
      ready = 1'b0;
      lstate = 0;
      slots.delete();
    endfunction

    function automatic void segment_reset(int unsigned mem);
      seg_loaded[mem] = 1'b0;
      seg_active[mem] = '0;
    endfunction

    function automatic void count(int unsigned index);
      if (counters[index] != '1) counters[index]++;
    endfunction

    function automatic void raise(int unsigned irq_bit, int err_bit = -1);
      irq_status[irq_bit] = 1'b1;
      if (err_bit >= 0) err_status[err_bit] = 1'b1;
    endfunction

    // Update of every segment from the table image, addresses truncated to the spare registers
    function automatic void update_segments();
      for (int unsigned k = 0; k < num_mems; k++) begin
        obr_row_t image = '0;
        for (int unsigned i = 0; i < geom[k].spare_rows; i++) begin
          image.row[i].en   = rows[k].row[i].en;
          image.row[i].addr = rows[k].row[i].addr & ((14'd1 << obr_row_bits(geom[k])) - 1);
        end
        for (int unsigned i = 0; i < geom[k].spare_ios; i++) begin
          image.io[i].en   = rows[k].io[i].en;
          image.io[i].addr = rows[k].io[i].addr & ((14'd1 << obr_io_bits(geom[k])) - 1);
        end
        seg_active[k] = image;
        seg_loaded[k] = 1'b1;
      end
    endfunction

    // Boot after a block reset
    function automatic void boot(bit chain_ok);
      bit from_segment[int unsigned];
      int unsigned highest = 0;
      bit any_word = 1'b0;

      // Take the chain image
      for (int unsigned k = 0; k < num_mems; k++) begin
        rows[k] = '0;
        rows[k].state = OBR_STATE_NOT_ANALYZED;
        if (!chain_ok || !seg_loaded[k]) continue;
        for (int unsigned i = 0; i < geom[k].spare_rows; i++) begin
          if (!seg_active[k].row[i].en) continue;
          rows[k].row[i].en = 1'b1;
          rows[k].row[i].addr = seg_active[k].row[i].addr;
          rows[k].row[i].in_mem = 1'b1;
          from_segment[k*4+i] = 1'b1;
        end
        for (int unsigned i = 0; i < geom[k].spare_ios; i++) begin
          if (!seg_active[k].io[i].en) continue;
          rows[k].io[i].en = 1'b1;
          rows[k].io[i].addr = seg_active[k].io[i].addr;
          rows[k].io[i].in_mem = 1'b1;
          from_segment[k*4+2+i] = 1'b1;
        end
      end
      if (!chain_ok) raise(OBR_IRQ_CHAIN, ERR_CHAIN_PASS1);

      // Read the fuse array
      for (int unsigned w = 0; w < fuse_words; w++) begin
        word_read_t word = decode(fuse[w]);
        if (fuse[w] != 0) begin
          highest  = w;
          any_word = 1'b1;
        end
        if (word.kind != WORD_RECORD || !record_valid(word.record)) continue;
        apply_record(word.record, from_segment);
      end
      fuse_next = any_word ? highest + 1 : 0;

      // Load the chain and mark the rows
      if (chain_ok) begin
        update_segments();
        count(CNT_CHAIN_LOADS);
      end
      for (int unsigned k = 0; k < num_mems; k++) begin
        if (chain_ok) begin
          for (int unsigned i = 0; i < 2; i++) begin
            if (rows[k].row[i].en) rows[k].row[i].in_mem = 1'b1;
            if (rows[k].io[i].en) rows[k].io[i].in_mem = 1'b1;
          end
          rows[k].state = any_enabled(rows[k]) ? OBR_STATE_LOADED : OBR_STATE_NOT_ANALYZED;
        end else if (any_pending(rows[k])) begin
          rows[k].state = OBR_STATE_PENDING;
        end
      end
      ready  = 1'b1;
      lstate = 1;
      raise(OBR_IRQ_DONE);
    endfunction

    function automatic bit record_valid(obr_record_t record);
      bit io = record.kind == OBR_KIND_IO;
      if (record.kind != OBR_KIND_ROW && record.kind != OBR_KIND_IO) return 1'b0;
      if (record.mem >= num_mems) return 1'b0;
      if (record.index >= spares(record.mem, io)) return 1'b0;
      if (!io && record.addr >= obr_rows(geom[record.mem])) return 1'b0;
      if (io && record.addr >= geom[record.mem].width) return 1'b0;
      return 1'b1;
    endfunction

    function automatic void apply_record(obr_record_t record, bit from_segment[int unsigned]);
      bit io = record.kind == OBR_KIND_IO;
      int unsigned key = record.mem * 4 + (io ? 2 : 0) + record.index;
      obr_spare_t spare = get_spare(rows[record.mem], io, record.index);
      if (from_segment.exists(key)) begin
        spare.fused = spare.addr == record.addr;
      end else begin
        spare.en = 1'b1;
        spare.addr = record.addr;
        spare.in_mem = 1'b0;
        spare.fused = 1'b1;
      end
      set_spare(record.mem, io, record.index, spare);
    endfunction

    // CHAIN_LOAD command
    function automatic void chain_load(bit chain_ok, bit first_pass_ok = 1'b0);
      if (chain_ok) begin
        update_segments();
        for (int unsigned k = 0; k < num_mems; k++) begin
          for (int unsigned i = 0; i < 2; i++) begin
            if (rows[k].row[i].en) rows[k].row[i].in_mem = 1'b1;
            if (rows[k].io[i].en) rows[k].io[i].in_mem = 1'b1;
          end
          if (rows[k].state == OBR_STATE_PENDING) rows[k].state = OBR_STATE_LOADED;
        end
        count(CNT_CHAIN_LOADS);
      end else begin
        raise(OBR_IRQ_CHAIN, first_pass_ok ? ERR_CHAIN_PASS2 : ERR_CHAIN_PASS1);
      end
      lstate = 1;
      raise(OBR_IRQ_DONE);
    endfunction

    // One pulse as the fuse macro takes it
    function automatic void pulse(int unsigned word, int unsigned bitpos);
      pulses++;
      if (dead[word][bitpos]) return;
      if (late[word][bitpos]) begin
        late_pulses[word*32+bitpos]++;
        if (late_pulses[word*32+bitpos] != 2) return;
      end
      fuse[word][bitpos] = 1'b1;
    endfunction

    function automatic int unsigned retries();
      return fuse_time1[19:16];
    endfunction

    // PROGRAM command, pgm_allow_i falls after allow_pulses pulses
    function automatic void program_spares(int unsigned allow_pulses = '1);
      lstate = 1;
      raise(OBR_IRQ_DONE);
      for (int unsigned k = 0; k < num_mems; k++) begin
        for (int unsigned s = 0; s < 4; s++) begin
          bit io = s >= 2;
          int unsigned index = s % 2;
          obr_spare_t spare;
          obr_record_t record;
          int stop;
          if (index >= spares(k, io)) continue;
          spare = get_spare(rows[k], io, index);
          if (!spare.en || !spare.in_mem || spare.fused) continue;
          record.kind = io ? OBR_KIND_IO : OBR_KIND_ROW;
          record.mem = 7'(k);
          record.index = index[0];
          record.addr = spare.addr;
          stop = program_record(record, allow_pulses);
          if (stop >= 0) begin
            raise(OBR_IRQ_PROGRAM, stop);
            return;
          end
          spare.fused = 1'b1;
          set_spare(k, io, index, spare);
        end
      end
    endfunction

    // Program one record, return the error bit that stops programming or -1
    function automatic int program_record(obr_record_t record, int unsigned allow_pulses);
      bit [31:0] target = encode(record);
      forever begin
        int unsigned w = fuse_next;
        bit ok;
        if (w == fuse_words) return ERR_PGM_FULL;

        // A word that is not blank is passed over, and programming stops
        if (fuse[w] != 0) begin
          fuse_next = w + 1;
          return ERR_PGM_NOT_BLANK;
        end

        // Data and check bits
        for (int unsigned b = 0; b < 30; b++) begin
          if (!target[b]) continue;
          if (pulses >= allow_pulses) begin
            fuse_next = w + 1;
            return ERR_PGM_DENIED;
          end
          pulse(w, b);
        end
        for (
            int unsigned round = 0; round < retries() && fuse[w][29:0] != target[29:0]; round++
        ) begin
          for (int unsigned b = 0; b < 30; b++) begin
            if (!target[b] || fuse[w][b]) continue;
            if (pulses >= allow_pulses) begin
              fuse_next = w + 1;
              return ERR_PGM_DENIED;
            end
            pulse(w, b);
          end
        end
        ok = fuse[w][29:0] == target[29:0];

        // Commit bits
        if (ok) begin
          for (int unsigned round = 0; round <= retries(); round++) begin
            if (round > 0 && fuse[w][31:30] != 0) break;
            for (int unsigned b = 30; b < 32; b++) begin
              if (pulses >= allow_pulses) begin
                fuse_next = w + 1;
                return ERR_PGM_DENIED;
              end
              pulse(w, b);
            end
          end
          ok = fuse[w][31:30] != 0;
        end
        fuse_next = w + 1;
        if (ok) begin
          count(CNT_RECORDS);
          return -1;
        end
        count(CNT_VERIFY_FAILS);
      end
    endfunction

    // Judge a CMD write, busy when a long operation runs
    function automatic int command(bit [31:0] value, bit busy, bit allow, bit record_taken = 0);
      int err = -1;
      bit [2:0] bits = value[2:0];
      if ($countones(bits) > 1) err = ERR_CMD_MULTI;
      else if ((bits[0] || bits[1]) && busy) err = ERR_CMD_BUSY;
      else if ((bits[0] || bits[1]) && (slots.num() != 0 || record_taken)) err = ERR_CMD_SLOT_OPEN;
      else if (bits[1] && !unlocked) err = ERR_CMD_LOCKED;
      else if (bits[1] && !allow) err = ERR_CMD_DENIED;
      unlocked = 1'b0;
      if (err >= 0) begin
        raise(OBR_IRQ_COMMAND, err);
        return err;
      end
      if (bits[2]) slots.delete();
      if (bits[0]) lstate = 2;
      if (bits[1]) lstate = 3;
      return -1;
    endfunction

    // One record taken by the stream
    function automatic void stream(bit [1:0] kind, int unsigned mem, int unsigned addr,
                                   bit [OBR_MAX_WIDTH-1:0] mask);
      int err = -1;
      if (kind == 3 || mem >= num_mems) err = ERR_RANGE;
      else if (kind == OBR_REC_FAIL && addr >= geom[mem].depth) err = ERR_RANGE;
      else if (kind == OBR_REC_FAIL && (mask >> geom[mem].width) != 0) err = ERR_RANGE;
      else if (kind == OBR_REC_BEGIN && slots.exists(mem)) err = ERR_BEGIN_OPEN;
      else if (kind == OBR_REC_BEGIN && slots.num() >= num_slots) err = ERR_BEGIN_FULL;
      else if (kind != OBR_REC_BEGIN && !slots.exists(mem)) err = ERR_NO_SLOT;
      if (err >= 0) begin
        raise(OBR_IRQ_STREAM, err);
        count(CNT_STREAM_ERRORS);
        return;
      end
      case (kind)
        OBR_REC_BEGIN: begin_analysis(mem);
        OBR_REC_FAIL: fail_record(mem, addr, mask);
        default: end_analysis(mem);
      endcase
    endfunction

    function automatic void begin_analysis(int unsigned mem);
      slot_t slot;
      obr_row_t row = rows[mem];
      for (int unsigned kind = 0; kind < 2; kind++) begin
        int highest = -1;
        for (int unsigned i = 0; i < spares(mem, kind[0]); i++) begin
          obr_spare_t spare = get_spare(row, kind[0], i);
          if (!spare.en) continue;
          highest = i;
          if (spare.in_mem) continue;
          if (kind == 0) slot.covered_rows.push_back(spare.addr);
          else slot.covered_ios.push_back(spare.addr[7:0]);
        end
        for (int i = highest + 1; i < int'(spares(mem, kind[0])); i++) begin
          if (kind == 0) slot.free_rows.push_back(i);
          else slot.free_ios.push_back(i);
        end
      end
      foreach (slot.subs[o]) begin
        slot.subs[o].position = 0;
        slot.subs[o].failed = 1'b0;
        slot.subs[o].row_count = 0;
        slot.subs[o].io_count = 0;
      end
      slots[mem] = slot;
    endfunction

    function automatic bit has(int unsigned list[$], int unsigned value);
      foreach (list[i]) if (list[i] == value) return 1'b1;
      return 1'b0;
    endfunction

    function automatic void fail_record(int unsigned mem, int unsigned addr,
                                        bit [OBR_MAX_WIDTH-1:0] mask);
      int unsigned row = row_of(mem, addr);
      foreach (slots[mem].subs[o]) begin
        sub_t sub = slots[mem].subs[o];
        bit [OBR_MAX_WIDTH-1:0] left = mask;
        bit covered = has(slots[mem].covered_rows, row);
        if (sub.failed) continue;
        for (int unsigned i = 0; i < sub.row_count; i++) if (sub.rows[i] == row) covered = 1'b1;
        if (covered) continue;
        for (int unsigned b = 0; b < OBR_MAX_WIDTH; b++) begin
          if (!left[b]) continue;
          if (has(slots[mem].covered_ios, b)) left[b] = 1'b0;
          for (int unsigned i = 0; i < sub.io_count; i++) if (sub.ios[i] == b) left[b] = 1'b0;
        end
        while (left != 0) begin
          bit letter;
          if (sub.position >= 4) begin
            sub.failed = 1'b1;
            break;
          end
          letter = ORDERS[o][3-sub.position];
          sub.position++;
          if (!letter) begin
            if (sub.row_count >= slots[mem].free_rows.size()) begin
              sub.failed = 1'b1;
              break;
            end
            sub.rows[sub.row_count] = row;
            sub.row_count++;
            break;
          end else begin
            int unsigned lowest = 0;
            if (sub.io_count >= slots[mem].free_ios.size()) begin
              sub.failed = 1'b1;
              break;
            end
            while (!left[lowest]) lowest++;
            sub.ios[sub.io_count] = lowest;
            sub.io_count++;
            left[lowest] = 1'b0;
          end
        end
        slots[mem].subs[o] = sub;
      end
    endfunction

    function automatic void end_analysis(int unsigned mem);
      slot_t slot = slots[mem];
      int best = -1;
      obr_row_t row = rows[mem];
      slots.delete(mem);
      count(CNT_ANALYSES);
      foreach (slot.subs[o]) begin
        if (slot.subs[o].failed) continue;
        if (best < 0 || slot.subs[o].row_count + slot.subs[o].io_count <
            slot.subs[best].row_count + slot.subs[best].io_count)
          best = o;
      end
      if (best < 0) begin
        row.state = OBR_STATE_UNREPAIRABLE;
        rows[mem] = row;
        count(CNT_UNREPAIRABLE);
        raise(OBR_IRQ_UNREPAIRABLE);
        return;
      end
      for (int unsigned i = 0; i < slot.subs[best].row_count; i++) begin
        obr_spare_t spare = '0;
        spare.en = 1'b1;
        spare.addr = 14'(slot.subs[best].rows[i]);
        row.row[slot.free_rows[i]] = spare;
      end
      for (int unsigned i = 0; i < slot.subs[best].io_count; i++) begin
        obr_spare_t spare = '0;
        spare.en = 1'b1;
        spare.addr = 14'(slot.subs[best].ios[i]);
        row.io[slot.free_ios[i]] = spare;
      end
      if (any_pending(row)) row.state = OBR_STATE_PENDING;
      else if (any_enabled(row)) row.state = OBR_STATE_LOADED;
      else row.state = OBR_STATE_CLEAN;
      rows[mem] = row;
    endfunction

    // Expected read of a register, with PSLVERR
    function automatic bit [31:0] reg_read(int unsigned addr, output bit error);
      error = 1'b0;
      if (addr >= REG_WINDOW) begin
        int unsigned mem = (addr - REG_WINDOW) / 32;
        int unsigned offset = (addr - REG_WINDOW) % 32;
        if (mem >= num_mems || offset >= 'h14 || addr[1:0] != 0) begin
          error = 1'b1;
          return 0;
        end
        return window_word(rows[mem], offset / 4);
      end
      case (addr)
        REG_ID: return OBR_ID;
        REG_CAPS: return {11'd0, 5'(chain_div), 8'(num_slots), 8'(num_mems)};
        REG_FUSE_CAPS: return fuse_words;
        REG_CHAIN_LEN: return chain_len();
        REG_STATUS:
        return {16'(fuse_next), 3'd0, 5'(slots.num()), 3'd0, unlocked, ready, 3'(lstate)};
        REG_CMD, REG_UNLOCK: return 0;
        REG_IRQ_STATUS: return 32'(irq_status);
        REG_IRQ_ENABLE: return 32'(irq_enable);
        REG_ERR_STATUS: return err_status;
        REG_FUSE_TIME0: return fuse_time0;
        REG_FUSE_TIME1: return fuse_time1 & 32'h000F_FFFF;
        REG_ANALYSES: return counters[CNT_ANALYSES];
        REG_UNREPAIRABLE: return counters[CNT_UNREPAIRABLE];
        REG_STREAM_ERRORS: return counters[CNT_STREAM_ERRORS];
        REG_RECORDS: return counters[CNT_RECORDS];
        REG_VERIFY_FAILS: return counters[CNT_VERIFY_FAILS];
        REG_CHAIN_LOADS: return counters[CNT_CHAIN_LOADS];
        default: begin
          error = 1'b1;
          return 0;
        end
      endcase
    endfunction

    function automatic bit [31:0] window_word(obr_row_t row, int unsigned index);
      obr_spare_t spare;
      if (index == 0) return 32'(row.state);
      spare = index == 1 ? row.row[0] : index == 2 ? row.row[1] : index == 3 ? row.io[0] : row.io[1];
      return {spare.en, spare.in_mem, spare.fused, 15'd0, spare.addr};
    endfunction

    // Expected write of a register, returns PSLVERR. A CMD write with every strobe goes to
    // command(), one with a strobe low carries no command but still disarms the unlock.
    function automatic bit reg_write(int unsigned addr, bit [31:0] data, bit [3:0] strobe,
                                     bit [2:0] prot);
      bit [31:0] mask = {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
      bit error;
      void'(reg_read(addr, error));
      if (addr >= REG_WINDOW || !prot[0]) error = 1'b1;
      if (error) return 1'b1;
      case (addr)
        REG_UNLOCK: if (strobe == 4'hF) unlocked = data == OBR_UNLOCK_KEY;
        REG_CMD: if (strobe != 4'hF) unlocked = 1'b0;
        REG_IRQ_STATUS: irq_status &= ~6'(data & mask);
        REG_IRQ_ENABLE: irq_enable = 6'((irq_enable & ~mask) | (data & mask));
        REG_ERR_STATUS: err_status &= ~(data & mask & 32'h0307_1F0F);
        REG_FUSE_TIME0: fuse_time0 = (fuse_time0 & ~mask) | (data & mask);
        REG_FUSE_TIME1: fuse_time1 = ((fuse_time1 & ~mask) | (data & mask)) & 32'h000F_FFFF;
        REG_ANALYSES, REG_UNREPAIRABLE, REG_STREAM_ERRORS, REG_RECORDS, REG_VERIFY_FAILS,
            REG_CHAIN_LOADS:
        if (strobe != 0) counters[(addr-REG_ANALYSES)/4] = '0;
        default: ;
      endcase
      return 1'b0;
    endfunction

    function automatic bit irq();
      return (irq_status & irq_enable) != 0;
    endfunction
  endclass

endpackage
