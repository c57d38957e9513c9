// Repair analyzer testbench package

package obm_repair_ana_pkg;
  import obm_repair_pkg::*;
  import obm_tb_pkg::word_t;
  import obm_tb_pkg::obm_tb_prng;

  localparam int unsigned ANA_GEOM_SEED = 32'h5EED_0A5A;
  localparam int unsigned ANA_NUM_EDGES = 10;

  // Geometry of one memory, the first entries fixed on the range limits
  function automatic obr_geom_t ana_geom_edge(int unsigned index);
    obr_geom_t geom;
    case (index)
      0: geom = '{depth: 64, width: 8, row_mux: 8, spare_rows: 2, spare_ios: 2};
      1: geom = '{depth: 16384, width: 144, row_mux: 1, spare_rows: 2, spare_ios: 2};
      2: geom = '{depth: 1000, width: 13, row_mux: 4, spare_rows: 1, spare_ios: 1};
      3: geom = '{depth: 16384, width: 8, row_mux: 2, spare_rows: 0, spare_ios: 2};
      4: geom = '{depth: 64, width: 144, row_mux: 1, spare_rows: 2, spare_ios: 0};
      5: geom = '{depth: 3000, width: 72, row_mux: 8, spare_rows: 0, spare_ios: 0};
      6: geom = '{depth: 1024, width: 32, row_mux: 4, spare_rows: 2, spare_ios: 2};
      7: geom = '{depth: 4096, width: 129, row_mux: 2, spare_rows: 1, spare_ios: 2};
      8: geom = '{depth: 8192, width: 9, row_mux: 4, spare_rows: 2, spare_ios: 1};
      default: geom = '{depth: 72, width: 16, row_mux: 8, spare_rows: 2, spare_ios: 2};
    endcase
    return geom;
  endfunction

  // Draw the geometry of memory k on a fixed seed, six draws per memory
  function automatic obr_geom_t ana_geom_entry(int unsigned seed, int unsigned k);
    obr_geom_t entry;
    int unsigned state = seed;
    int unsigned draw[6];
    int unsigned exponent;
    int unsigned depth;
    int unsigned row_mux;
    int unsigned width;
    for (int unsigned step = 0; step <= k; step++) begin
      for (int unsigned d = 0; d < 6; d++) begin
        state ^= state << 13;
        state ^= state >> 17;
        state ^= state << 5;
        draw[d] = state;
      end
    end
    if (k < ANA_NUM_EDGES) return ana_geom_edge(k);

    // Pick the depth on a log scale, a power of two one time in three
    row_mux = 1 << (draw[0] % 4);
    exponent = 6 + draw[1] % 9;
    depth = 1 << exponent;
    if (draw[2] % 3 != 0) depth += draw[2] % depth;
    if (depth > 16384) depth = 16384;
    depth -= depth % row_mux;

    // Pick the width, a customary one half of the time
    if (draw[3] % 2 == 0) begin
      case (draw[3] / 2 % 8)
        0: width = 8;
        1: width = 16;
        2: width = 32;
        3: width = 64;
        4: width = 128;
        5: width = 144;
        6: width = 72;
        default: width = 39;
      endcase
    end else begin
      width = 8 + draw[3] / 2 % 137;
    end
    entry.depth = depth;
    entry.width = width;
    entry.row_mux = row_mux;
    entry.spare_rows = draw[4] % 3;
    entry.spare_ios = draw[5] % 3;
    return entry;
  endfunction

  // Fill the table one entry per call, because the simulator folds a constant function that
  // returns one entry but not one that fills an array of structures
  `define ANA_GEOM_8(first) \
  ana_geom_entry(ANA_GEOM_SEED, first), ana_geom_entry(ANA_GEOM_SEED, first + 1), \
  ana_geom_entry(ANA_GEOM_SEED, first + 2), ana_geom_entry(ANA_GEOM_SEED, first + 3), \
  ana_geom_entry(ANA_GEOM_SEED, first + 4), ana_geom_entry(ANA_GEOM_SEED, first + 5), \
  ana_geom_entry(ANA_GEOM_SEED, first + 6), ana_geom_entry(ANA_GEOM_SEED, first + 7)

  localparam obr_geom_table_t ANA_GEOM = '{
      `ANA_GEOM_8(0),
      `ANA_GEOM_8(8),
      `ANA_GEOM_8(16),
      `ANA_GEOM_8(24),
      `ANA_GEOM_8(32),
      `ANA_GEOM_8(40),
      `ANA_GEOM_8(48),
      `ANA_GEOM_8(56),
      `ANA_GEOM_8(64),
      `ANA_GEOM_8(72),
      `ANA_GEOM_8(80),
      `ANA_GEOM_8(88),
      `ANA_GEOM_8(96),
      `ANA_GEOM_8(104),
      `ANA_GEOM_8(112),
      `ANA_GEOM_8(120)
  };
  `undef ANA_GEOM_8

  typedef enum int {
    CLASS_ROW,
    CLASS_IO,
    CLASS_CLUSTER,
    CLASS_SCATTER,
    CLASS_MIX,
    CLASS_SPARE,
    CLASS_NONE,
    CLASS_COUNT
  } fault_class_e;

  function automatic string class_name(int cls);
    case (cls)
      CLASS_ROW: return "row";
      CLASS_IO: return "io";
      CLASS_CLUSTER: return "cluster";
      CLASS_SCATTER: return "scatter";
      CLASS_MIX: return "mix";
      CLASS_SPARE: return "spare";
      default: return "none";
    endcase
  endfunction

  function automatic string row_text(obr_row_t row);
    string text;
    text = $sformatf("state %0d", row.state);
    for (int i = 0; i < OBR_MAX_SPARES; i++) begin
      text = {
        text,
        $sformatf(
            " row%0d(en %0d addr %0d mem %0d fuse %0d)",
            i,
            row.row[i].en,
            row.row[i].addr,
            row.row[i].in_mem,
            row.row[i].fused
        )
      };
    end
    for (int i = 0; i < OBR_MAX_SPARES; i++) begin
      text = {
        text,
        $sformatf(
            " io%0d(en %0d addr %0d mem %0d fuse %0d)",
            i,
            row.io[i].en,
            row.io[i].addr,
            row.io[i].in_mem,
            row.io[i].fused
        )
      };
    end
    return text;
  endfunction

  `include "obm_repair_ana_spares.svh"
  `include "obm_repair_ana_model.svh"
  `include "obm_repair_ana_solver.svh"
  `include "obm_repair_ana_map.svh"
  `include "obm_repair_ana_ref.svh"

endpackage
