// Record-level reference of the analyzer: slots, stream errors and table writes

typedef struct {
  int       mem;
  obr_row_t row;
  bit       unrepairable;
  int       tag;
} ana_write_t;

class ana_ref;
  int unsigned   num_mems;
  int unsigned   num_slots;
  obr_geom_t     geom            [OBR_MAX_MEMS];
  obr_row_t      table_rows      [OBR_MAX_MEMS];
  bit            table_known     [OBR_MAX_MEMS];
  ana_slot_model open_slots[int];
  int            slot_tag[int];
  ana_write_t    writes          [           $];
  bit            events          [           $];
  obr_err_t      errors          [           $];
  int unsigned   taken                           = 0;
  int unsigned   dropped                         = 0;
  int unsigned   analyses                        = 0;
  int unsigned   count_range                     = 0;
  int unsigned   count_open                      = 0;
  int unsigned   count_full                      = 0;
  int unsigned   count_no_slot                   = 0;
  int            unknown_base                    = 0;

  function new(int unsigned num_mems, int unsigned num_slots, obr_geom_table_t geom_table);
    this.num_mems  = num_mems;
    this.num_slots = num_slots;
    foreach (geom[k]) begin
      geom[k] = geom_table[k];
      table_known[k] = 1'b0;
    end
  endfunction

  // Expected error of one record, in the order of the rules
  function obr_err_t judge(int kind, int mem, int addr, word_t mask);
    obr_err_t err = '0;
    if (kind == OBR_REC_BAD || mem >= int'(num_mems)) err.stream_range = 1'b1;
    else if (kind == OBR_REC_FAIL && addr >= int'(geom[mem].depth)) err.stream_range = 1'b1;
    else if (kind == OBR_REC_FAIL && (mask >> geom[mem].width) != '0) err.stream_range = 1'b1;
    else if (kind == OBR_REC_BEGIN && open_slots.exists(mem)) err.stream_begin_open = 1'b1;
    else if (kind == OBR_REC_BEGIN && open_slots.num() >= int'(num_slots))
      err.stream_begin_full = 1'b1;
    else if (kind != OBR_REC_BEGIN && !open_slots.exists(mem)) err.stream_no_slot = 1'b1;
    return err;
  endfunction

  // Take one record, tagged with the analysis it belongs to
  function obr_err_t take(int kind, int mem, int addr, word_t mask, int tag = -1);
    obr_err_t err = judge(kind, mem, addr, mask);
    taken++;
    if (err != '0) begin
      errors.push_back(err);
      dropped++;
      if (err.stream_range) count_range++;
      if (err.stream_begin_open) count_open++;
      if (err.stream_begin_full) count_full++;
      if (err.stream_no_slot) count_no_slot++;
      return err;
    end
    case (kind)
      OBR_REC_BEGIN: begin
        if (!table_known[mem]) unknown_base++;
        open_slots[mem] = new(geom[mem], table_rows[mem]);
        slot_tag[mem]   = tag;
      end
      OBR_REC_FAIL: open_slots[mem].fail(addr, mask);
      default: begin
        ana_write_t write;
        write.mem = mem;
        write.row = open_slots[mem].result();
        write.unrepairable = write.row.state == OBR_STATE_UNREPAIRABLE;
        write.tag = slot_tag[mem];
        writes.push_back(write);
        events.push_back(write.unrepairable);
        table_rows[mem]  = write.row;
        table_known[mem] = 1'b1;
        open_slots.delete(mem);
        slot_tag.delete(mem);
        analyses++;
      end
    endcase
    return err;
  endfunction

  function void preload(int mem, obr_row_t row);
    table_rows[mem]  = row;
    table_known[mem] = 1'b1;
  endfunction

  function void clear();
    open_slots.delete();
    slot_tag.delete();
  endfunction

  function void reset();
    clear();
    writes.delete();
    events.delete();
    errors.delete();
  endfunction

  function bit is_open(int mem);
    return open_slots.exists(mem);
  endfunction
endclass

// One table access of the testbench
class ana_port_op;
  bit       we;
  int       mem;
  obr_row_t row;
  bit       done   = 1'b0;
  obr_row_t rdata;

  function new(bit we, int mem, obr_row_t row = '0);
    this.we  = we;
    this.mem = mem;
    this.row = row;
  endfunction
endclass

// One analysis of the exact test
class ana_job;
  ana_map     map;
  ana_solver  solver;
  int         stage     = 0;
  int         next      = -1;
  bit         written   = 1'b0;
  obr_row_t   observed;
  ana_port_op op;

  function new(ana_map map);
    this.map = map;
    solver   = new(map.geom, map.base, map.cells);
  endfunction
endclass
