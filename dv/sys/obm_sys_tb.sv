// System testbench of obm_top

`include "obm_apb_host.svh"

module obm_sys_tb
  import obm_pkg::*;
  import obm_sys_pkg::*;
#(
    parameter int unsigned BUILD = BUILD_MAIN,
    parameter bit EXTENDED_EN = 1'b1,
    parameter bit FORCED_SLOT_EN = 1'b1,
    parameter bit FAIL_LOG_EN = 1'b1
);

  localparam int unsigned NUM_ARRAYS = build_num_arrays(BUILD);
  localparam obm_table_t DEPTH = build_depth(BUILD);
  localparam obm_table_t WIDTH = build_width(BUILD);
  localparam obm_table_t DOMAIN = build_domain(BUILD);
  localparam int unsigned RADIX = build_radix(BUILD);
  localparam int unsigned FAIL_LOG_DEPTH = 16;
  localparam int unsigned MAX_W = obm_max_width(WIDTH, NUM_ARRAYS);
  localparam int unsigned HALF_PERIOD = 5;

  // Clock and resets
  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  logic                             bist_rst_n;
  logic            [NUM_ARRAYS-1:0] mission_rst_n;
  longint unsigned                  cycle;
  always @(posedge clk) cycle <= cycle + 1;

  // APB
  obm_apb_if apb (.clk(clk));
  obm_apb_host                                  host;
  logic             [                      7:0] irq;

  // Mission buses
  logic             [           NUM_ARRAYS-1:0] m_req;
  logic             [           NUM_ARRAYS-1:0] m_we;
  logic             [NUM_ARRAYS*OBM_ADDR_W-1:0] m_addr;
  logic             [     NUM_ARRAYS*MAX_W-1:0] m_wdata;
  logic             [           NUM_ARRAYS-1:0] m_ready;
  logic             [     NUM_ARRAYS*MAX_W-1:0] m_rdata;
  logic             [           NUM_ARRAYS-1:0] m_rvalid;
  obm_sys_traffic_t                             traffic       [NUM_ARRAYS];
  obm_sys_access_t                              directed      [NUM_ARRAYS];
  int unsigned                                  directed_count[NUM_ARRAYS];
  logic                                         stats_clear;

  // Figures of each master
  int unsigned                                  agent_errors  [NUM_ARRAYS];
  longint unsigned                              agent_accepted[NUM_ARRAYS];
  longint unsigned                              agent_reads   [NUM_ARRAYS];
  longint unsigned                              agent_worst   [NUM_ARRAYS];
  longint unsigned                              agent_waited  [NUM_ARRAYS];
  longint unsigned                              agent_stalls  [NUM_ARRAYS];
  longint unsigned                              agent_busy    [NUM_ARRAYS];

  obm_top #(
      .NUM_ARRAYS    (NUM_ARRAYS),
      .DEPTH         (DEPTH),
      .WIDTH         (WIDTH),
      .DOMAIN        (DOMAIN),
      .RADIX         (RADIX),
      .EXTENDED_EN   (EXTENDED_EN),
      .FORCED_SLOT_EN(FORCED_SLOT_EN),
      .FAIL_LOG_EN   (FAIL_LOG_EN),
      .FAIL_LOG_DEPTH(FAIL_LOG_DEPTH)
  ) dut (
      .clk_i         (clk),
      .bist_rst_ni   (bist_rst_n),
      .mission_rst_ni(mission_rst_n),
      .psel_i        (apb.psel),
      .penable_i     (apb.penable),
      .pwrite_i      (apb.pwrite),
      .paddr_i       (apb.paddr),
      .pwdata_i      (apb.pwdata),
      .pstrb_i       (apb.pstrb),
      .pprot_i       (apb.pprot),
      .prdata_o      (apb.prdata),
      .pready_o      (apb.pready),
      .pslverr_o     (apb.pslverr),
      .irq_o         (irq),
      .m_req_i       (m_req),
      .m_we_i        (m_we),
      .m_addr_i      (m_addr),
      .m_wdata_i     (m_wdata),
      .m_ready_o     (m_ready),
      .m_rdata_o     (m_rdata),
      .m_rvalid_o    (m_rvalid)
  );

  // One mission master per array
  for (genvar k = 0; k < NUM_ARRAYS; k++) begin : g_array
    logic [OBM_MAX_WIDTH-1:0] wdata_full;
    logic [OBM_MAX_WIDTH-1:0] rdata_full;

    assign m_wdata[k*MAX_W+:MAX_W] = wdata_full[MAX_W-1:0];
    assign rdata_full = OBM_MAX_WIDTH'(m_rdata[k*MAX_W+:MAX_W]);

    obm_sys_agent #(
        .DEPTH(DEPTH[k]),
        .WIDTH(WIDTH[k])
    ) u_agent (
        .clk            (clk),
        .now            (cycle),
        .index          (k),
        .mission_rst_n  (mission_rst_n[k]),
        .traffic        (traffic[k]),
        .stats_clear    (stats_clear),
        .directed_access(directed[k]),
        .directed_count (directed_count[k]),
        .req            (m_req[k]),
        .we             (m_we[k]),
        .addr           (m_addr[k*OBM_ADDR_W+:OBM_ADDR_W]),
        .wdata          (wdata_full),
        .ready          (m_ready[k]),
        .rdata          (rdata_full),
        .rvalid         (m_rvalid[k]),
        .error_count    (agent_errors[k]),
        .accepted_count (agent_accepted[k]),
        .read_count     (agent_reads[k]),
        .worst_wait     (agent_worst[k]),
        .waited_once    (agent_waited[k]),
        .stall_count    (agent_stalls[k]),
        .busy_count     (agent_busy[k])
    );
  end

  // Checks and figures
  int unsigned failures;
  string test_name;

  function automatic void fail(string text);
    failures++;
    $display("[%0t] CHECK FAILED: %s", $time, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: %s, stopped at cycle %0d", test_name, cycle));
  endfunction

  function automatic void figure(string name, string value, string target, bit met);
    string line = $sformatf("FIGURE %s %s target %s", name, value, target);
    if (!met) line = {line, " (not met)"};
    $display("%s", line);
    if (!met) fail($sformatf("figure %s = %s misses target %s", name, value, target));
  endfunction

  // Wait for falling edges, where every stimulus changes
  task automatic cycles(int unsigned count);
    repeat (count) @(negedge clk);
  endtask

  task automatic bist_reset(int unsigned length = 8);
    @(negedge clk);
    bist_rst_n = 1'b0;
    cycles(length);
    bist_rst_n = 1'b1;
  endtask

  task automatic mission_reset(int unsigned k, int unsigned length = 4);
    @(negedge clk);
    mission_rst_n[k] = 1'b0;
    cycles(length);
    mission_rst_n[k] = 1'b1;
  endtask

  // Queue one access on the master of array k, which takes it at the next rising edge. An
  // access queued during the master's mission reset is on the bus in the first cycle after
  // release. Queue at most one access per array and cycle.
  function automatic void mission_access(int unsigned k, bit we, int unsigned address,
                                         logic [OBM_MAX_WIDTH-1:0] data = '0);
    directed[k] = '{we: we, addr: OBM_ADDR_W'(address), data: data};
    directed_count[k]++;
  endfunction

  // Register shortcuts
  task automatic rd(logic [15:0] addr, output logic [31:0] data);
    host.read(addr, data);
  endtask

  task automatic wr(logic [15:0] addr, logic [31:0] data);
    host.write(addr, data);
  endtask

  function automatic logic [15:0] greg(logic [11:0] offset);
    return global_reg(offset);
  endfunction

  function automatic logic [15:0] dreg(int unsigned d, logic [11:0] offset);
    return domain_reg(d, offset);
  endfunction

  function automatic logic [31:0] dctrl_value(bit enable, bit extended, int unsigned weight,
                                              int unsigned starve_limit);
    return {8'h0, 8'(starve_limit), 3'h0, 5'(weight), 6'h0, extended, enable};
  endfunction

  function automatic logic [31:0] ctrl_value(bit enable, int unsigned cap);
    return {19'h0, 5'(cap), 7'h0, enable};
  endfunction

  function automatic logic [31:0] all_arrays();
    return NUM_ARRAYS >= 32 ? 32'hFFFF_FFFF : 32'((64'd1 << NUM_ARRAYS) - 1);
  endfunction

  function automatic int unsigned popcount(logic [31:0] bits);
    int unsigned count = 0;
    for (int i = 0; i < 32; i++) count += bits[i];
    return count;
  endfunction

  function automatic logic [31:0] domain_arrays(int unsigned d);
    logic [31:0] bits = '0;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) if (DOMAIN[k] == d) bits[k] = 1'b1;
    return bits;
  endfunction

  // Wait until the settle window after a bist reset has passed
  task automatic wait_settled();
    logic [31:0] status;
    int unsigned polls = 0;
    do begin
      rd(greg(REG_STATUS), status);
      polls++;
    end while (status[8] && polls < 1000);
    if (status[8]) fail("STATUS.SETTLING never fell");
  endtask

  // Stop testing, wait until nothing is in flight
  task automatic quiesce(int unsigned limit = 200000);
    logic [31:0] status;
    int unsigned polls = 0;
    wr(greg(REG_CTRL), ctrl_value(0, 4));
    do begin
      rd(greg(REG_STATUS), status);
      polls++;
    end while (status[7:0] != 0 && polls < limit / 3);
    if (status[7:0] != 0) fail($sformatf("%0d arrays still in flight", status[7:0]));
  endtask

  // Start every test from both resets with all masters idle
  task automatic start_clean();
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) traffic[k] = TRAFFIC_NONE;
    @(negedge clk);
    bist_rst_n = 1'b0;
    mission_rst_n = '0;
    cycles(8);
    bist_rst_n = 1'b1;
    mission_rst_n = '1;
    cycles(2);
  endtask

  // In-flight monitor, polling ARRAY_INFLIGHT[0] whenever the bus is free
  bit monitor_on;
  bit monitor_running;
  int unsigned cap_limit;
  int unsigned monitor_gap;
  longint unsigned busy_time[NUM_ARRAYS];
  longint unsigned flight_starts[NUM_ARRAYS];
  longint unsigned monitor_samples;
  int unsigned max_in_flight;
  logic [31:0] last_inflight;

  task automatic monitor_clear();
    foreach (busy_time[k]) begin
      busy_time[k] = 0;
      flight_starts[k] = 0;
    end
    monitor_samples = 0;
    max_in_flight   = 0;
  endtask

  task automatic monitor_loop();
    logic [31:0] bits;
    longint unsigned last_cycle;
    monitor_running = 1;
    last_cycle = cycle;
    last_inflight = '0;
    while (monitor_on) begin
      rd(greg(REG_ARRAY_INFLIGHT), bits);
      monitor_samples++;
      for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
        if (last_inflight[k]) busy_time[k] += cycle - last_cycle;
        if (bits[k] && !last_inflight[k]) flight_starts[k]++;
      end
      if (popcount(bits) > max_in_flight) max_in_flight = popcount(bits);
      if (popcount(bits) > cap_limit)
        fail($sformatf(
             "%0d arrays in flight (%08h) above the cap %0d", popcount(bits), bits, cap_limit));
      if ((bits & ~all_arrays()) != 0) fail($sformatf("absent array in flight: %08h", bits));
      last_inflight = bits;
      last_cycle = cycle;
      if (monitor_gap != 0) cycles(monitor_gap);
    end
    monitor_running = 0;
  endtask

  task automatic monitor_start();
    monitor_clear();
    monitor_on = 1;
    fork
      monitor_loop();
    join_none
    #1;
  endtask

  task automatic monitor_stop();
    monitor_on = 0;
    wait (!monitor_running);
  endtask

  `include "obm_sys_root.svh"
  `include "obm_sys_regs.svh"
  `include "obm_sys_sched.svh"
  `include "obm_sys_traffic.svh"
  `include "obm_sys_big.svh"

  // Cycle watchdog
  longint unsigned watchdog_limit;
  always @(posedge clk) begin
    if (cycle > watchdog_limit) begin
      $display("TEST FAILED: %s watchdog at cycle %0d", test_name, cycle);
      $fatal(1, "watchdog");
    end
  end

  initial begin
    int unsigned seed;
    cycle = 0;
    failures = 0;
    monitor_on = 0;
    monitor_running = 0;
    cap_limit = 16;
    monitor_gap = 0;
    void'($value$plusargs("poll_gap=%d", monitor_gap));
    stats_clear = 1'b0;
    bist_rst_n = 1'b0;
    mission_rst_n = '0;
    for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
      traffic[k] = TRAFFIC_NONE;
      directed[k] = '0;
      directed_count[k] = 0;
    end
    if (!$value$plusargs("test=%s", test_name)) test_name = "regs";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("watchdog=%d", watchdog_limit)) watchdog_limit = 10_000_000;
    void'($urandom(seed));
    host = new(apb, HALF_PERIOD, "apb");
    host.idle();
    $display("test %s, build %0d, %0d arrays, seed %0d", test_name, BUILD, NUM_ARRAYS, seed);

    case (test_name)
      "regs": test_regs();
      "collide": test_collide();
      "options": test_options();
      "sched": test_sched();
      "mission": test_mission();
      "progress": test_progress();
      "fair_w8": test_fairness(0);
      "fair_mix1": test_fairness(1);
      "fair_mix2": test_fairness(2);
      "fair_cap1": test_full_fairness(1);
      "fair_cap4": test_full_fairness(4);
      "fair_cap16": test_full_fairness(16);
      "restore16": test_full_restore();
      "radix": test_full_radix();
      default: begin
        bit known;
        run_big_test(test_name, known);
        if (!known) fail($sformatf("unknown test %s", test_name));
      end
    endcase

    // Collect the masters' own checks
    cycles(4);
    for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    if (agent_errors[k] != 0)
      fail($sformatf("mission master %0d found %0d errors", k, agent_errors[k]));
    $display("finished at cycle %0d, %0d APB transfers", cycle, host.transfers);
    if (host.errors != 0) fail($sformatf("%0d APB host errors", host.errors));
    if (failures == 0) $display("TEST PASSED: %s", test_name);
    else $display("TEST FAILED: %s, %0d checks failed", test_name, failures);
    $finish;
  end

endmodule
