// Osier-MBIST top-level testbench

module obm_top_tb #(
    int unsigned CONFIG = 0
);
  import obm_pkg::*;
  import obm_tb_pkg::*;

  // Build configurations
  localparam int unsigned N = CONFIG == 1 ? 16 : 6;

  function automatic obm_table_t config_depth(int unsigned config_id);
    obm_table_t t = '{default: 64};
    if (config_id == 0) begin
      t[1] = 100;
      t[2] = 4096;
      t[4] = 100;
      t[5] = 128;
    end
    return t;
  endfunction

  function automatic obm_table_t config_width(int unsigned config_id);
    obm_table_t t = '{default: 8};
    int unsigned mixed[6] = '{8, 13, 144, 32, 8, 16};
    int unsigned narrow[4] = '{8, 13, 16, 32};
    for (int k = 0; k < 16; k++) t[k] = config_id == 1 ? narrow[k%4] : (k < 6 ? mixed[k] : 8);
    return t;
  endfunction

  // Put array 2 in domain 7 in the 6-array build, so domains 2 and 6 have no arrays and each
  // lies between populated ones. Every other array stays in the domain of its own number, which
  // several tests rely on.
  function automatic obm_table_t config_domain(int unsigned config_id);
    obm_table_t t = '{default: 0};
    for (int k = 0; k < 16; k++) t[k] = config_id == 0 && k == 2 ? 7 : k % 8;
    return t;
  endfunction

  localparam obm_table_t DEPTH_T = config_depth(CONFIG);
  localparam obm_table_t WIDTH_T = config_width(CONFIG);
  localparam obm_table_t DOMAIN_T = config_domain(CONFIG);
  localparam int unsigned MAX_W = obm_max_width(WIDTH_T, N);
  localparam int unsigned AW = OBM_ADDR_W;

  // Clock and resets
  logic clk = 1'b0;
  logic bist_rst_n;
  logic [N-1:0] mission_rst_n;
  int unsigned cycle;

  always #1 clk = ~clk;

  // APB
  logic psel;
  logic penable;
  logic pwrite;
  logic [15:0] paddr;
  logic [31:0] pwdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic [31:0] prdata;
  logic pready;
  logic pslverr;
  logic [7:0] irq;

  // Mission ports
  logic [N-1:0] m_req;
  logic [N-1:0] m_we;
  logic [N*AW-1:0] m_addr;
  logic [N*MAX_W-1:0] m_wdata;
  logic [N-1:0] m_ready;
  logic [N*MAX_W-1:0] m_rdata;
  logic [N-1:0] m_rvalid;

  obm_top #(
      .NUM_ARRAYS(N),
      .DEPTH(DEPTH_T),
      .WIDTH(WIDTH_T),
      .DOMAIN(DOMAIN_T)
  ) dut (
      .clk_i(clk),
      .bist_rst_ni(bist_rst_n),
      .mission_rst_ni(mission_rst_n),
      .psel_i(psel),
      .penable_i(penable),
      .pwrite_i(pwrite),
      .paddr_i(paddr),
      .pwdata_i(pwdata),
      .pstrb_i(pstrb),
      .pprot_i(pprot),
      .prdata_o(prdata),
      .pready_o(pready),
      .pslverr_o(pslverr),
      .irq_o(irq),
      .m_req_i(m_req),
      .m_we_i(m_we),
      .m_addr_i(m_addr),
      .m_wdata_i(m_wdata),
      .m_ready_o(m_ready),
      .m_rdata_o(m_rdata),
      .m_rvalid_o(m_rvalid)
  );

  // Testbench state
  mission_agent agents[N];
  word_t shadow[N][];
  word_t masks[N];
  bit faulty[N];
  bit rd_pending[N];
  word_t rd_expect[N];
  bit accepted_now[N];
  longint mission_reads[N];
  longint mission_writes[N];
  int last_slot[N];
  bit req_low_seen[N];
  bit rst_prev[N];
  longint forced_slots[N];
  bit force_en_cfg;
  int errors;
  bit tb_started = 1'b0;
  int checks;
  string test_name;

  // Run triggers on test progress
  typedef enum int {
    TRIG_NONE,
    TRIG_WRITE,
    TRIG_FETCH_WRITE,
    TRIG_FLAG
  } trig_e;
  trig_e trig_kind[N];
  longint trig_at[N];
  longint ops_base[N];
  longint directed_at[N];
  bit trig_hit[N];
  int trig_addr[N];
  test_op_t trig_ops[N][$];

  function automatic void fail(string msg);
    errors++;
    if (errors <= 40) $display("ERROR [%s] cycle %0d: %s", test_name, cycle, msg);
    stop_at_error($sformatf("TEST FAILED: %0d errors, stopped in %s at cycle %0d", errors,
                            test_name, cycle));
  endfunction

  function automatic void check(bit ok, string msg);
    checks++;
    if (!ok) fail(msg);
  endfunction

  function automatic longint test_ops(int k);
    if (!rams.exists(k) || rams[k] == null) return 0;
    return rams[k].reads + rams[k].writes - mission_reads[k] - mission_writes[k] - ops_base[k];
  endfunction

  // Mission monitor and scoreboard
  always @(posedge clk) begin
    word_t rdata;
    int addr;
    word_t wdata;
    bit accepted;
    cycle++;
    for (int k = 0; k < int'(N) && tb_started && cycle > 3; k++) begin
      rdata = word_t'(m_rdata[k*MAX_W+:MAX_W]);
      addr = int'(m_addr[k*AW+:AW]);
      wdata = word_t'(m_wdata[k*MAX_W+:MAX_W]);
      accepted = m_req[k] && m_ready[k];

      // Read data
      if (rd_pending[k]) begin
        if (!m_rvalid[k]) fail($sformatf("array %0d read data missing", k));
        else if (!faulty[k] && (rdata & masks[k]) != rd_expect[k])
          fail($sformatf("array %0d read %h, true value %h", k, rdata & masks[k], rd_expect[k]));
        if (m_rvalid[k] && (rdata & ~masks[k]) != '0)
          fail($sformatf("array %0d read data above WIDTH not zero", k));
      end else if (m_rvalid[k]) fail($sformatf("array %0d rvalid without a read", k));
      rd_pending[k] = 1'b0;

      // Ready rules and forced slots
      if (!mission_rst_n[k] && m_ready[k]) fail($sformatf("array %0d ready in mission reset", k));
      if (mission_rst_n[k] && !rst_prev[k] && m_ready[k])
        fail($sformatf("array %0d ready in the first cycle after mission reset", k));
      if (mission_rst_n[k] && rst_prev[k] && !m_ready[k]) begin
        forced_slots[k]++;
        if (!force_en_cfg) fail($sformatf("array %0d forced slot while disabled", k));
        if (int'(cycle) - last_slot[k] < int'(OBM_MIN_FORCE_SPACING))
          fail($sformatf("array %0d forced slots %0d cycles apart", k, int'(cycle) - last_slot[k]));
        if (!req_low_seen[k])
          fail($sformatf("array %0d forced slot without an idle request cycle since the last one", k));
        // The slot's own cycle counts toward the next backlog-drain check
        last_slot[k] = int'(cycle);
        req_low_seen[k] = !m_req[k];
      end else if (!mission_rst_n[k]) begin
        last_slot[k] = int'(cycle);
        req_low_seen[k] = 1'b0;
      end else if (!m_req[k]) req_low_seen[k] = 1'b1;
      rst_prev[k] = mission_rst_n[k];

      // Accepted accesses
      accepted_now[k] = accepted;
      if (accepted && addr >= DEPTH_T[k]) fail($sformatf("array %0d address past depth", k));
      else if (accepted && m_we[k]) begin
        shadow[k][addr] = wdata & masks[k];
        mission_writes[k]++;
      end else if (accepted) begin
        rd_pending[k] = 1'b1;
        rd_expect[k]  = shadow[k][addr];
        mission_reads[k]++;
      end
    end
  end

  // Mission drivers and progress triggers
  always @(negedge clk) begin
    longint  done;
    access_t acc;
    for (int k = 0; k < int'(N); k++) begin
      if (agents[k] == null) continue;

      // Trigger on test progress
      if (!tb_started) continue;
      if (trig_kind[k] != TRIG_NONE && test_ops(k) >= trig_at[k]) begin
        done = test_ops(k);
        acc.we = 1'b1;
        acc.data = rams[k].random_word();
        case (trig_kind[k])
          TRIG_WRITE: begin
            acc.addr = trig_addr[k] >= 0 ? trig_addr[k] : $urandom_range(DEPTH_T[k] - 1, 0);
            agents[k].directed.push_back(acc);
            trig_kind[k] = TRIG_NONE;
            trig_hit[k]  = 1'b1;
          end
          TRIG_FETCH_WRITE: begin
            if (done > 0 && done < trig_ops[k].size() && trig_ops[k][done].we &&
                !trig_ops[k][done-1].we) begin
              acc.addr = trig_ops[k][done-1].addr;
              trig_addr[k] = acc.addr;
              agents[k].directed.push_back(acc);
              trig_kind[k] = TRIG_NONE;
              trig_hit[k]  = 1'b1;
            end
          end
          default: begin
            trig_kind[k] = TRIG_NONE;
            trig_hit[k]  = 1'b1;
          end
        endcase
      end

      // Next request
      // Note test progress when a directed access is taken
      if (accepted_now[k] && agents[k].req && agents[k].cur_directed) directed_at[k] = test_ops(k);

      // Refusals in a reset cycle do not count as waits
      agents[k].step(accepted_now[k], int'(cycle));
      if (!mission_rst_n[k]) agents[k].wait_cycles = 0;
      m_req[k] <= agents[k].req;
      m_we[k] <= agents[k].cur.we;
      m_addr[k*AW+:AW] <= AW'(agents[k].req ? agents[k].cur.addr : $urandom);
      m_wdata[k*MAX_W+:MAX_W] <= MAX_W'(agents[k].cur.data);
    end
  end

  // APB host
  bit apb_busy;

  task automatic apb_transfer(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                              output logic [31:0] rdata, output bit error,
                              input logic [3:0] strb = 4'hf, input logic [2:0] prot = 3'b001,
                              input bit now = 1'b0);
    int waited = 0;
    while (apb_busy) @(negedge clk);
    apb_busy = 1'b1;
    if (!now) @(negedge clk);
    psel <= 1'b1;
    penable <= 1'b0;
    pwrite <= write;
    paddr <= addr;
    pwdata <= wdata;
    pstrb <= write ? strb : 4'h0;
    pprot <= prot;
    @(negedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
      if (waited > 64) $fatal(1, "TEST FAILED: APB transfer to %h never completed", addr);
    end while (!pready);
    rdata = prdata;
    error = pslverr;
    @(negedge clk);
    psel <= 1'b0;
    penable <= 1'b0;
    apb_busy = 1'b0;
  endtask

  task automatic reg_write(logic [15:0] addr, logic [31:0] data);
    logic [31:0] rdata;
    bit error;
    apb_transfer(1'b1, addr, data, rdata, error);
    if (error) fail($sformatf("APB write %h refused", addr));
  endtask

  task automatic reg_read(logic [15:0] addr, output logic [31:0] data);
    bit error;
    apb_transfer(1'b0, addr, '0, data, error);
    if (error) fail($sformatf("APB read %h refused", addr));
  endtask

  function automatic logic [15:0] dreg(int d, logic [11:0] offset);
    return 16'(16'h1000 * (d + 1)) | 16'(offset);
  endfunction

  function automatic logic [15:0] areg(int k);
    return 16'(REG_ARRAY_STATUS) + 16'(4 * k);
  endfunction

  // Registers of one array
  typedef struct {
    int       state;
    int       outcome;
    int       cause;
    bit [7:0] fail_mask;
    int       first_pair;
    bit       starved;
    int       consec;
  } status_t;

  task automatic read_status(int k, output status_t s);
    logic [31:0] v;
    reg_read(areg(k), v);
    s.state = int'(v[1:0]);
    s.outcome = int'(v[3:2]);
    s.cause = int'(v[6:4]);
    s.fail_mask = v[15:8];
    s.first_pair = int'(v[18:16]);
    s.starved = v[19];
    s.consec = int'(v[27:20]);
  endtask

  typedef struct {
    int runs;
    int aborts;
    int fails;
  } counts_t;

  task automatic read_counts(int d, output counts_t c);
    logic [31:0] v;
    reg_read(dreg(d, REG_RUN_COUNT), v);
    c.runs = int'(v);
    reg_read(dreg(d, REG_ABORT_COUNT), v);
    c.aborts = int'(v);
    reg_read(dreg(d, REG_FAIL_COUNT), v);
    c.fails = int'(v);
  endtask

  task automatic clear_counts();
    for (int d = 0; d < 8; d++) begin
      reg_write(dreg(d, REG_RUN_COUNT), 0);
      reg_write(dreg(d, REG_ABORT_COUNT), 0);
      reg_write(dreg(d, REG_FAIL_COUNT), 0);
    end
  endtask

  // Copy the raw memory into the shadow after the contents were invalidated
  function automatic void adopt_contents(int k);
    shadow[k] = new[DEPTH_T[k]];
    foreach (shadow[k][a]) shadow[k][a] = rams[k].mem[a];
  endfunction

  // Raw contents must be the true values once an array is idle with a clean map
  function automatic int check_contents(int k, string where);
    int bad = 0;
    if (faulty[k]) return 0;
    foreach (shadow[k][a]) begin
      if (rams[k].mem[a] != shadow[k][a]) begin
        if (bad < 3)
          fail($sformatf(
               "%s: array %0d word %0d raw %h, true %h", where, k, a, rams[k].mem[a], shadow[k][a]
               ));
        bad++;
      end
    end
    checks++;
    return bad;
  endfunction

  // Describe which words are stored complemented
  function automatic string polarity_picture(int k);
    int flipped = 0;
    int low = -1;
    int high = -1;
    foreach (shadow[k][a]) begin
      if (rams[k].mem[a] != shadow[k][a] && rams[k].mem[a] == (~shadow[k][a] & masks[k])) begin
        flipped++;
        if (low < 0) low = a;
        high = a;
      end
    end
    return $sformatf("%0d words complemented, from %0d to %0d", flipped, low, high);
  endfunction

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until no array of the mask is in flight or due, seen twice
  task automatic wait_quiet(logic [31:0] mask, int limit, string what);
    logic [31:0] inflight;
    logic [31:0] due;
    int quiet = 0;
    int start = int'(cycle);
    while (quiet < 2) begin
      reg_read(REG_ARRAY_INFLIGHT, inflight);
      reg_read(REG_ARRAY_DUE, due);
      if (((inflight | due) & mask) == 0) quiet++;
      else quiet = 0;
      if (int'(cycle) - start > limit) begin
        fail($sformatf(
             "%s: arrays %h still busy after %0d cycles (in flight %h, due %h)",
             what,
             mask,
             limit,
             inflight,
             due
             ));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // Wait until no array of the mask is in flight, seen twice
  task automatic wait_idle(logic [31:0] mask, int limit, string what);
    logic [31:0] inflight;
    int quiet = 0;
    int start = int'(cycle);
    while (quiet < 2) begin
      reg_read(REG_ARRAY_INFLIGHT, inflight);
      if ((inflight & mask) == 0) quiet++;
      else quiet = 0;
      if (int'(cycle) - start > limit) begin
        fail($sformatf("%s: arrays %h still in flight after %0d cycles", what, mask, limit));
        return;
      end
      wait_cycles(8);
    end
  endtask

  // Reset everything and adopt the memory contents as true values
  task automatic reset_all();
    bist_rst_n <= 1'b0;
    mission_rst_n <= '0;
    foreach (agents[k]) begin
      agents[k].idle();
      agents[k].directed.delete();
      trig_kind[k] = TRIG_NONE;
      faulty[k] = 1'b0;
      if (rams.exists(k)) rams[k].clear_faults();
    end
    wait_cycles(4);
    foreach (agents[k]) adopt_contents(k);
    bist_rst_n <= 1'b1;
    mission_rst_n <= '1;
    force_en_cfg = 1'b1;
    wait_cycles(NUM_SETTLE);
  endtask

  localparam int NUM_SETTLE = N + 24;

  // Program every domain and the global controls
  task automatic setup(int cap = 16, bit [7:0] extended = '0, bit force_en = 1'b1,
                       int force_wait = 32, int stall_limit = 4096, bit [7:0] enabled = '1,
                       int starve = 8);
    for (int d = 0; d < 8; d++) begin
      reg_write(dreg(d, REG_PERIOD), 32'hffff_ffff);
      reg_write(dreg(d, REG_DCTRL), {8'd0, 8'(starve), 3'd0, 5'd1, 6'd0, extended[d], enabled[d]});
      reg_write(dreg(d, REG_IRQ_ENABLE), 32'h3);
    end
    reg_write(REG_SLOT_CFG, {16'd0, 8'(force_wait), 7'd0, force_en});

    // Give the new setting time to reach the tiles before slots count as errors
    if (force_en) force_en_cfg = 1'b1;
    else if (force_en_cfg) begin
      wait_cycles(32);
      force_en_cfg = 1'b0;
    end
    reg_write(REG_STALL_LIMIT, 32'(stall_limit));
    reg_write(REG_CTRL, {19'd0, 5'(cap), 7'd0, 1'b1});
  endtask

  task automatic make_due(logic [31:0] mask);
    reg_write(REG_ARRAY_DUE, mask);
  endtask

  // Snapshot of the access counters of one array
  typedef struct {
    longint reads;
    longint writes;
    longint mreads;
    longint mwrites;
  } snap_t;

  function automatic snap_t snap(int k);
    snap_t s;
    s.reads   = rams[k].reads;
    s.writes  = rams[k].writes;
    s.mreads  = mission_reads[k];
    s.mwrites = mission_writes[k];
    return s;
  endfunction

  function automatic void test_counts(int k, snap_t s, output longint reads, output longint writes);
    reads  = rams[k].reads - s.reads - (mission_reads[k] - s.mreads);
    writes = rams[k].writes - s.writes - (mission_writes[k] - s.mwrites);
  endfunction

  // Compare the test operation stream at the RAM with the element table
  function automatic void check_op_stream(int k, bit extended, string where);
    test_op_t expected[$] = model_of(k, extended).ops;
    int mismatches = 0;
    checks++;
    if (rams[k].log_addr.size() != expected.size())
      fail($sformatf(
           "%s: array %0d issued %0d test operations, expected %0d",
           where,
           k,
           rams[k].log_addr.size(),
           expected.size()
           ));
    foreach (expected[i]) begin
      if (i >= rams[k].log_addr.size()) break;
      if (expected[i].we != rams[k].log_we[i] || expected[i].addr != rams[k].log_addr[i]) begin
        if (mismatches == 0)
          fail($sformatf(
               "%s: array %0d operation %0d is %s %0d, expected %s %0d",
               where,
               k,
               i,
               rams[k].log_we[i] ? "w" : "r",
               rams[k].log_addr[i],
               expected[i].we ? "w" : "r",
               expected[i].addr
               ));
        mismatches++;
      end
    end
  endfunction

  // Record only test accesses: mission accesses are removed from the log by the monitor
  bit log_test_only;
  bit log_stop;
  always @(negedge clk) begin
    if (log_test_only) begin
      for (int k = 0; k < int'(N); k++) begin
        if (rams.exists(
                k
            ) && rams[k].log_on && accepted_now[k] && rams[k].log_addr.size() > 0) begin
          void'(rams[k].log_addr.pop_back());
          void'(rams[k].log_we.pop_back());
        end
      end
      if (log_stop) begin
        for (int k = 0; k < int'(N); k++) if (rams.exists(k)) rams[k].log_on = 1'b0;
        log_test_only = 1'b0;
        log_stop = 1'b0;
      end
    end
  end

  `include "obm_top_tests.svh"
  `include "obm_top_domains.svh"

  // Test selection
  initial begin
    string list;
    int watchdog;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    m_req = '0;
    m_we = '0;
    m_addr = '0;
    m_wdata = '0;
    bist_rst_n = 1'b0;
    mission_rst_n = '0;
    cycle = 0;
    errors = 0;
    checks = 0;
    apb_busy = 1'b0;
    log_test_only = 1'b0;
    log_stop = 1'b0;
    force_en_cfg = 1'b1;
    test_name = "start";
    for (int k = 0; k < int'(N); k++) begin
      agents[k] = new(k, int'(DEPTH_T[k]), WIDTH_T[k]);
      agents[k].reset_stats();
      agents[k].req = 1'b0;
      agents[k].wait_cycles = 0;
      agents[k].phase = 0;
      masks[k] = agents[k].mask;
      last_slot[k] = 0;
      faulty[k] = 1'b0;
      rd_pending[k] = 1'b0;
      accepted_now[k] = 1'b0;
      mission_reads[k] = 0;
      mission_writes[k] = 0;
      req_low_seen[k] = 1'b0;
      rst_prev[k] = 1'b0;
      forced_slots[k] = 0;
      trig_kind[k] = TRIG_NONE;
      trig_hit[k] = 1'b0;
      ops_base[k] = 0;
    end
    tb_started = 1'b1;
    if (!$value$plusargs("tests=%s", list)) list = "all";
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 20_000_000;
    fork
      begin
        wait_cycles(watchdog);
        $fatal(1, "TEST FAILED: watchdog after %0d cycles in %s", watchdog, test_name);
      end
    join_none
    wait_cycles(2);
    foreach (agents[k]) begin
      if (!rams.exists(k)) $fatal(1, "TEST FAILED: no RAM model registered for array %0d", k);
      $display("array %0d: %0d x %0d, domain %0d, RAM %s", k, DEPTH_T[k], WIDTH_T[k], DOMAIN_T[k],
               rams[k].path);
    end
    run_tests(list);
    errors += ram_errors;
    $display("checks %0d, errors %0d, cycles %0d", checks, errors, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
