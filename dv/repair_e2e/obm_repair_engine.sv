// BIST engine model with a fail stream

module obm_repair_engine
  import obm_repair_pkg::*;
  import obm_repair_e2e_pkg::*;
#(
    parameter int unsigned HALF_PERIOD = 5
) (
    input  logic                             clk_i,
    output logic [  E2E_MEMS-1:0]            mem_req_o,
    output logic [  E2E_MEMS-1:0]            mem_we_o,
    output logic [  E2E_MEMS-1:0][     13:0] mem_addr_o,
    output logic [  E2E_MEMS-1:0][E2E_W-1:0] mem_wdata_o,
    input  logic [  E2E_MEMS-1:0][E2E_W-1:0] mem_rdata_i,
    output logic                             fs_valid_o,
    input  logic                             fs_ready_i,
    output logic [           1:0]            fs_kind_o,
    output logic [ OBR_MEM_W-1:0]            fs_mem_o,
    output logic [OBR_ADDR_W-1:0]            fs_addr_o,
    output logic [     E2E_W-1:0]            fs_mask_o
);
  // Records waiting for the stream
  record_t     mem_queue             [E2E_MEMS] [$];
  record_t     direct_queue          [       $];
  record_t     taken_log             [       $];

  // Stream knobs and statistics
  int unsigned gap_percent = 20;
  int unsigned fails                 [E2E_MEMS];
  int unsigned marches_running = 0;
  int unsigned valid_cycles = 0;
  int unsigned taken_count = 0;
  int unsigned fail_valid_cycles = 0;
  int unsigned fail_taken = 0;
  int unsigned stall_cycles = 0;
  bit          stream_enabled = 1'b1;

  // Last record taken and retests taken within three cycles of their memory's END
  record_t     last_taken;
  time         last_take = 0;
  int unsigned quick_retests = 0;

  // Record picked for the stream and not yet offered
  record_t     current;
  bit          holding = 1'b0;

  initial begin
    mem_req_o = '0;
    mem_we_o = '0;
    mem_addr_o = '0;
    mem_wdata_o = '0;
    fs_valid_o = 1'b0;
    fs_kind_o = '0;
    fs_mem_o = '0;
    fs_addr_o = '0;
    fs_mask_o = '0;
  end

  function automatic void clear_stats();
    valid_cycles = 0;
    taken_count = 0;
    fail_valid_cycles = 0;
    fail_taken = 0;
    stall_cycles = 0;
    quick_retests = 0;
  endfunction

  function automatic record_t make_record(bit [1:0] kind, int unsigned mem, int unsigned addr = 0,
                                          mask_t mask = '0, int unsigned gap = 0);
    record_t record;
    record.kind = kind;
    record.mem  = mem;
    record.addr = addr;
    record.mask = mask;
    record.gap  = gap;
    return record;
  endfunction

  // Queue a record in program order, after gap idle cycles
  function automatic void send(bit [1:0] kind, int unsigned mem, int unsigned addr = 0,
                               mask_t mask = '0, int unsigned gap = 0);
    direct_queue.push_back(make_record(kind, mem, addr, mask, gap));
  endfunction

  function automatic bit idle();
    if (direct_queue.size() != 0 || marches_running != 0 || fs_valid_o || holding) return 1'b0;
    for (int k = 0; k < E2E_MEMS; k++) if (mem_queue[k].size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  // Wait until every queued record has been taken
  task automatic drain(int unsigned limit = 2_000_000);
    int unsigned cycles = 0;
    while (!idle() && cycles < limit) begin
      @(posedge clk_i);
      cycles++;
    end
    @(posedge clk_i);
  endtask

  // Data background of a word
  function automatic mask_t background(int unsigned mem, int unsigned pattern, int unsigned word,
                                       bit invert);
    mask_t data = '0;
    mask_t used = '0;
    int unsigned row = word >> obr_log2(E2E_GEOM[mem].row_mux);
    for (int b = 0; b < E2E_GEOM[mem].width; b++) used[b] = 1'b1;
    if (pattern == 1) begin
      for (int b = 0; b < E2E_W; b++) data[b] = b[0] ^ row[0];
    end
    if (invert) data = ~data;
    return data & used;
  endfunction

  // One March C- over one memory: up(w0) up(r0,w1) up(r1,w0) down(r0,w1) down(r1,w0) up(r0)
  task automatic march_one(int unsigned mem, int unsigned pattern);
    int unsigned depth = E2E_GEOM[mem].depth;
    bit check_pending = 1'b0;
    mask_t expected = '0;
    int unsigned read_addr = 0;
    int unsigned elements[6][3] = '{
        '{1, 0, 2},
        '{1, 0, 1},
        '{1, 1, 0},
        '{0, 0, 1},
        '{0, 1, 0},
        '{1, 0, 3}
    };
    for (int element = 0; element < 6; element++) begin
      bit up = elements[element][0] != 0;
      for (int step = 0; step < depth; step++) begin
        int unsigned word = up ? step : depth - 1 - step;
        bit read_value = elements[element][1] != 0;
        int unsigned write_op = elements[element][2];
        int unsigned ops = element == 0 || element == 5 ? 1 : 2;
        for (int op = 0; op < ops; op++) begin
          bit is_write = element == 0 || (op == 1 && element != 5);
          bit write_value = element == 0 ? 1'b0 : write_op == 1;
          @(negedge clk_i);
          check_read(mem, check_pending, read_addr, expected);
          mem_req_o[mem]  = 1'b1;
          mem_we_o[mem]   = is_write;
          mem_addr_o[mem] = 14'(word);
          if (is_write) begin
            mem_wdata_o[mem] = background(mem, pattern, word, write_value);
          end else begin
            check_pending = 1'b1;
            read_addr = word;
            expected = background(mem, pattern, word, read_value);
          end
        end
      end
    end
    @(negedge clk_i);
    check_read(mem, check_pending, read_addr, expected);
    mem_req_o[mem] = 1'b0;
    mem_we_o[mem]  = 1'b0;
  endtask

  // Compare the read of the previous cycle and queue a FAIL record
  task automatic check_read(int unsigned mem, ref bit check_pending, input int unsigned addr,
                            input mask_t expected);
    mask_t failing;
    if (!check_pending) return;
    check_pending = 1'b0;
    failing = (mem_rdata_i[mem] ^ expected) & background(mem, 0, 0, 1'b1);
    if (failing != '0) begin
      fails[mem]++;
      mem_queue[mem].push_back(make_record(OBR_REC_FAIL, mem, addr, failing));
    end
  endtask

  // Test one memory with every background, framed by BEGIN and END
  task automatic test_one(int unsigned mem, int unsigned patterns);
    mem_queue[mem].push_back(make_record(OBR_REC_BEGIN, mem));
    for (int pattern = 0; pattern < patterns; pattern++) march_one(mem, pattern);
    mem_queue[mem].push_back(make_record(OBR_REC_END, mem));
    marches_running--;
  endtask

  // One tester per memory, started by run
  bit          [E2E_MEMS-1:0] start_mask = '0;
  int unsigned                run_patterns = 2;

  for (genvar k = 0; k < E2E_MEMS; k++) begin : g_tester
    initial begin
      forever begin
        wait (start_mask[k]);
        test_one(k, run_patterns);
        start_mask[k] = 1'b0;
      end
    end
  end

  // Test a set of memories at once and wait for the last record to be taken
  task automatic run(bit [E2E_MEMS-1:0] memories, int unsigned patterns = 2);
    run_patterns = patterns;
    for (int k = 0; k < E2E_MEMS; k++) begin
      if (memories[k]) begin
        fails[k] = 0;
        marches_running++;
      end
    end
    start_mask = memories;
    drain();
  endtask

  // Pick the next record: program order first, then a random memory with a record
  function automatic bit pick(output record_t record);
    int unsigned ready_mems[$];
    if (direct_queue.size() != 0) begin
      record = direct_queue.pop_front();
      return 1'b1;
    end
    for (int k = 0; k < E2E_MEMS; k++) if (mem_queue[k].size() != 0) ready_mems.push_back(k);
    if (ready_mems.size() == 0) return 1'b0;
    if ($urandom_range(99) < gap_percent) return 1'b0;
    record = mem_queue[ready_mems[$urandom_range(ready_mems.size()-1)]].pop_front();
    return 1'b1;
  endfunction

  // Drive records on the falling edge and see them taken one unit before the rising edge
  initial begin
    automatic int unsigned gap_left = 0;
    automatic bit taken = 1'b0;
    forever begin
      @(negedge clk_i);
      if (taken) begin
        fs_valid_o = 1'b0;
        taken = 1'b0;
      end
      if (!fs_valid_o && stream_enabled) begin
        if (!holding) holding = pick(current);
        if (holding && gap_left == 0 && current.gap != 0) begin
          gap_left = current.gap;
          current.gap = 0;
        end
        if (holding && gap_left == 0) begin
          fs_valid_o = 1'b1;
          fs_kind_o = current.kind;
          fs_mem_o = OBR_MEM_W'(current.mem);
          fs_addr_o = OBR_ADDR_W'(current.addr);
          fs_mask_o = current.mask;
          holding = 1'b0;
        end else if (gap_left != 0) begin
          gap_left--;
        end
      end
      #(HALF_PERIOD - 1);
      if (fs_valid_o) begin
        valid_cycles++;
        if (fs_kind_o == OBR_REC_FAIL) fail_valid_cycles++;
        if (fs_ready_i === 1'b1) begin
          taken = 1'b1;
          taken_count++;
          if (fs_kind_o == OBR_REC_FAIL) fail_taken++;
          if (fs_kind_o == OBR_REC_BEGIN && last_taken.kind == OBR_REC_END &&
              last_taken.mem == fs_mem_o && $time - last_take <= 3 * 2 * HALF_PERIOD)
            quick_retests++;
          last_taken = make_record(fs_kind_o, fs_mem_o, fs_addr_o, fs_mask_o);
          last_take  = $time;
          taken_log.push_back(last_taken);
        end else begin
          stall_cycles++;
        end
      end
    end
  end
endmodule
