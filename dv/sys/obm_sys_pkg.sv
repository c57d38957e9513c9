// System testbench types, builds and scheduler model

package obm_sys_pkg;
  import obm_pkg::*;

  // Mission traffic of one array
  typedef enum logic [2:0] {
    TRAFFIC_OFF       = 3'd0,
    TRAFFIC_HOLD      = 3'd1,
    TRAFFIC_QUEUE     = 3'd2,
    TRAFFIC_BURST     = 3'd3,
    TRAFFIC_SATURATED = 3'd4,
    TRAFFIC_DROP      = 3'd5
  } obm_sys_traffic_e;

  // Rates are in parts per thousand
  typedef struct packed {
    obm_sys_traffic_e mode;
    logic [9:0]       load;
    logic [9:0]       write_rate;
    logic [9:0]       hot_rate;
    logic [13:0]      hot_addr;
    logic [7:0]       burst_max;
  } obm_sys_traffic_t;

  localparam obm_sys_traffic_t TRAFFIC_NONE = '{
      mode: TRAFFIC_OFF,
      load: '0,
      write_rate: '0,
      hot_rate: '0,
      hot_addr: '0,
      burst_max: '0
  };

  // One access queued by the testbench on a mission master
  typedef struct packed {
    logic                     we;
    logic [OBM_ADDR_W-1:0]    addr;
    logic [OBM_MAX_WIDTH-1:0] data;
  } obm_sys_access_t;

  // Builds of the system testbench
  localparam int unsigned BUILD_MAIN = 0;
  localparam int unsigned BUILD_PROGRESS = 1;
  localparam int unsigned BUILD_SMALL = 2;
  localparam int unsigned BUILD_FULL = 3;
  localparam int unsigned BUILD_FULL_R2 = 4;
  localparam int unsigned BUILD_FULL_R8 = 5;

  localparam int unsigned MAIN_ARRAYS = 18;

  function automatic int unsigned build_num_arrays(int unsigned build);
    case (build)
      BUILD_PROGRESS: return 1;
      BUILD_SMALL: return 3;
      BUILD_FULL, BUILD_FULL_R2, BUILD_FULL_R8: return FULL_ARRAYS;
      default: return MAIN_ARRAYS;
    endcase
  endfunction

  function automatic int unsigned build_radix(int unsigned build);
    case (build)
      BUILD_FULL_R2: return 2;
      BUILD_FULL_R8: return 8;
      default: return 4;
    endcase
  endfunction

  function automatic bit build_is_full(int unsigned build);
    return build inside {BUILD_FULL, BUILD_FULL_R2, BUILD_FULL_R8};
  endfunction

  // Full build: 128 arrays on eight shapes, domains of 40, 1, 24, 16, 20, 12, 8 and 7
  // arrays spread across the tree
  localparam int unsigned FULL_ARRAYS = 128;
  localparam int unsigned FULL_SHAPES = 8;
  localparam int unsigned FULL_SHAPE_DEPTH[FULL_SHAPES] = '{64, 100, 128, 200, 256, 96, 160, 80};
  localparam int unsigned FULL_SHAPE_WIDTH[FULL_SHAPES] = '{8, 13, 16, 32, 8, 144, 72, 9};
  localparam int unsigned FULL_DOMAIN_SIZE[8] = '{40, 1, 24, 16, 20, 12, 8, 7};

  // Weights of the full-build fairness tests
  localparam int unsigned FULL_WEIGHT[8] = '{8, 1, 7, 5, 6, 4, 3, 2};

  function automatic obm_table_t full_domain_table();
    obm_table_t  by_rank = '{default: 0};
    obm_table_t  table_out = '{default: 0};
    int unsigned rank = 0;
    for (int unsigned d = 0; d < 8; d++) begin
      for (int unsigned n = 0; n < FULL_DOMAIN_SIZE[d]; n++) begin
        by_rank[rank] = d;
        rank++;
      end
    end
    for (int unsigned k = 0; k < FULL_ARRAYS; k++) table_out[k] = by_rank[(k*37)%FULL_ARRAYS];
    return table_out;
  endfunction

  // Main build: two arrays per domain, four in domain 7, domain 0 on the longest arrays
  localparam int unsigned MAIN_DEPTH[MAIN_ARRAYS] = '{
      256,
      256,
      64,
      100,
      128,
      200,
      96,
      256,
      64,
      160,
      192,
      128,
      80,
      224,
      64,
      128,
      256,
      100
  };
  localparam int unsigned MAIN_WIDTH[MAIN_ARRAYS] = '{
      8,
      16,
      8,
      13,
      32,
      8,
      24,
      8,
      72,
      8,
      16,
      8,
      12,
      8,
      8,
      32,
      8,
      9
  };
  localparam int unsigned MAIN_DOMAIN[MAIN_ARRAYS] = '{
      0,
      0,
      1,
      1,
      2,
      2,
      3,
      3,
      4,
      4,
      5,
      5,
      6,
      6,
      7,
      7,
      7,
      7
  };

  function automatic obm_table_t build_depth(int unsigned build);
    obm_table_t table_out = '{default: 64};
    case (build)
      BUILD_PROGRESS: table_out[0] = 4096;
      BUILD_SMALL: begin
        table_out[0] = 64;
        table_out[1] = 100;
        table_out[2] = 128;
      end
      BUILD_FULL, BUILD_FULL_R2, BUILD_FULL_R8:
      for (int k = 0; k < FULL_ARRAYS; k++) table_out[k] = FULL_SHAPE_DEPTH[k%FULL_SHAPES];
      default: for (int k = 0; k < MAIN_ARRAYS; k++) table_out[k] = MAIN_DEPTH[k];
    endcase
    return table_out;
  endfunction

  function automatic obm_table_t build_width(int unsigned build);
    obm_table_t table_out = '{default: 8};
    case (build)
      BUILD_PROGRESS: table_out[0] = 32;
      BUILD_SMALL: begin
        table_out[0] = 8;
        table_out[1] = 16;
        table_out[2] = 144;
      end
      BUILD_FULL, BUILD_FULL_R2, BUILD_FULL_R8:
      for (int k = 0; k < FULL_ARRAYS; k++) table_out[k] = FULL_SHAPE_WIDTH[k%FULL_SHAPES];
      default: for (int k = 0; k < MAIN_ARRAYS; k++) table_out[k] = MAIN_WIDTH[k];
    endcase
    return table_out;
  endfunction

  function automatic obm_table_t build_domain(int unsigned build);
    obm_table_t table_out = '{default: 0};
    case (build)
      BUILD_PROGRESS: table_out[0] = 0;
      BUILD_SMALL: begin
        table_out[0] = 0;
        table_out[1] = 1;
        table_out[2] = 7;
      end
      BUILD_FULL, BUILD_FULL_R2, BUILD_FULL_R8: table_out = full_domain_table();
      default: for (int k = 0; k < MAIN_ARRAYS; k++) table_out[k] = MAIN_DOMAIN[k];
    endcase
    return table_out;
  endfunction

  // Register addresses
  function automatic logic [15:0] global_reg(logic [11:0] offset);
    return {4'h0, offset};
  endfunction

  function automatic logic [15:0] domain_reg(int unsigned domain, logic [11:0] offset);
    return 16'(((domain + 1) << 12) | offset);
  endfunction

endpackage
