// Scheduler behaviour seen at the top

// Poll in-flight bits until a mask of arrays is in flight or the limit passes
task automatic wait_inflight(logic [31:0] mask, bit state, int unsigned limit, string what);
  logic [31:0] bits;
  longint unsigned start = cycle;
  do
    rd(greg(REG_ARRAY_INFLIGHT), bits);
  while (((bits & mask) != (state ? mask : 32'h0)) && cycle - start < limit);
  if ((bits & mask) != (state ? mask : 32'h0))
    fail($sformatf("%s: in-flight %08h after %0d cycles", what, bits, limit));
endtask

// No START in the settle window, restoring arrays take cap slots
task automatic sched_settle_and_restore();
  logic [31:0] stamp;
  logic [31:0] bits;
  logic [31:0] status;
  logic [31:0] long_arrays;
  longint unsigned release_cycle;
  longint signed release_interval;
  int unsigned restoring;
  int unsigned settle_cycles;
  obm_apb_result_t result;

  $display("[%0t] settle window", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), all_arrays());
  wr(dreg(1, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_ARRAY_DUE), domain_arrays(1));
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  wait_inflight(domain_arrays(1), 1'b1, 5000, "domain 1 runs");
  quiesce();

  // Runs started right after a bist reset must wait for the settle window
  @(negedge clk);
  bist_rst_n = 1'b0;
  cycles(3);
  bist_rst_n = 1'b1;
  release_cycle = cycle;
  release_interval = interval_now();
  host.align();
  wr(greg(REG_ARRAY_DUE), domain_arrays(1));
  wr(dreg(1, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  settle_cycles = SETTLE_CYCLES;
  $display("[%0t] settle window of %0d cycles", $time, settle_cycles);
  for (int i = 0; i < settle_cycles / 3 + 8; i++) begin
    host.xfer(1'b0, greg(REG_STATUS), '0, 4'h0, 3'b001, result);
    status = result.rdata;
    stamp  = 32'(setup_interval(result) + 1 - release_interval);
    if (status[8] != (stamp < settle_cycles))
      fail($sformatf("SETTLING reads %0d in cycle %0d after release", status[8], stamp));
    if (status[7:0] != 0 && stamp < settle_cycles)
      fail($sformatf("%0d in flight in cycle %0d of the settle window", status[7:0], stamp));
  end
  quiesce();

  // Cap-many runs in M1 scan2 of 256-word arrays, then a bist reset
  long_arrays = 32'h0000_0003 | 32'h1 << 7 | 32'h1 << 16;
  $display("[%0t] bist reset with four runs in scan2 (arrays %08h)", $time, long_arrays);
  wr(greg(REG_ARRAY_EN), long_arrays);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_ARRAY_DUE), long_arrays);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  wait_inflight(long_arrays, 1'b1, 5000, "four long runs");
  cycles(256 + 300);
  bist_rst_n = 1'b0;
  cycles(4);
  bist_rst_n = 1'b1;
  release_cycle = cycle;

  // New demand at once on the other arrays, cap 4
  wr(greg(REG_ARRAY_EN), all_arrays());
  wr(greg(REG_ARRAY_DUE), all_arrays() & ~long_arrays);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_CTRL), ctrl_value(1, 4));

  // Disable domain 0 while its two arrays restore, which must not change their outcome
  wr(dreg(0, REG_DCTRL), dctrl_value(0, 0, 1, 8));
  rd(greg(REG_ARRAY_INFLIGHT), bits);
  restoring = popcount(bits & long_arrays);
  $display("[%0t] %0d restoring arrays in flight after release (%08h)", $time, restoring, bits);
  if ((bits & long_arrays) != long_arrays)
    fail($sformatf("restoring arrays %08h not all in flight (%08h)", long_arrays, bits));
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    if (!long_arrays[k]) continue;
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
    if (bits[k] && status[1:0] != 2'd2)
      fail($sformatf("array %0d STATE %0d, restoring expected", k, status[1:0]));
  end
  do begin
    rd(greg(REG_ARRAY_INFLIGHT), bits);
    if (popcount(bits) > 4) fail($sformatf("%08h in flight with restores at cap 4", bits));
  end while ((bits & long_arrays) != 0 && cycle - release_cycle < 20000);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    if (!long_arrays[k]) continue;
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
    if (status[3:2] != 2'd3 || status[6:4] != 3'd5 || status[27:20] != 0)
      fail($sformatf(
           "array %0d ARRAY_STATUS %08h after restore, aborted bist reset expected", k, status));
  end
  host.check(dreg(0, REG_ABORT_COUNT), 32'd2, '1, "ABORT_COUNT of domain 0 after restores");
  quiesce();
endtask

// DR-5: a period shorter than a run
task automatic sched_short_period();
  logic [31:0] data;
  longint unsigned runs = 0;
  longint unsigned aborts = 0;
  longint unsigned starts = 0;
  longint unsigned window = 60_000;
  $display("[%0t] period shorter than a run", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), all_arrays());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'd100);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, d + 1, 8));
  end
  cap_limit = 4;
  monitor_start();
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  cycles(window);
  wr(greg(REG_CTRL), ctrl_value(0, 4));
  wait_inflight(all_arrays(), 1'b0, 20_000, "runs end after disable");
  monitor_stop();
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    rd(dreg(d, REG_RUN_COUNT), data);
    runs += data;
    rd(dreg(d, REG_ABORT_COUNT), data);
    aborts += data;
  end
  foreach (flight_starts[k]) starts += flight_starts[k];
  $display("%0d runs, %0d aborts, %0d in-flight periods seen, at most %0d in flight", runs, aborts,
           starts, max_in_flight);
  if (runs + aborts != starts)
    fail($sformatf("%0d terminal events for %0d in-flight periods", runs + aborts, starts));
  if (max_in_flight != 4) fail($sformatf("at most %0d in flight at cap 4", max_in_flight));

  // Compare the domains' shares and the run count with the scheduler model
  begin
    obm_tb_pkg::obm_sched_model model = new(NUM_ARRAYS, DEPTH, DOMAIN);
    longint unsigned busy[OBM_NUM_DOMAINS];
    longint unsigned total = 0;
    longint unsigned model_runs = 0;
    for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
      model.weight[d] = d + 1;
      model.domain_enable[d] = 1'b1;
      busy[d] = 0;
    end
    model.cap = 4;
    model.run_saturated(window);
    foreach (busy_time[k]) busy[DOMAIN[k]] += busy_time[k];
    foreach (busy[d]) total += busy[d];
    foreach (model.runs[d]) model_runs += model.runs[d];
    $display("model: %0d runs in %0d cycles", model_runs, window);
    if (runs * 10 < model_runs * 8 || runs * 10 > model_runs * 12)
      fail($sformatf("%0d runs, the model predicts %0d", runs, model_runs));
    for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
      real measured = total == 0 ? 0.0 : 100.0 * real'(busy[d]) / real'(total);
      $display("domain %0d weight %0d: in-flight share %.2f%%, model %.2f%%", d, d + 1, measured,
               model.share(d));
      if (measured - model.share(d) > 5.0 || model.share(d) - measured > 5.0)
        fail($sformatf("domain %0d share %.2f%%, model %.2f%%", d, measured, model.share(d)));
    end
  end
endtask

// DR-7: a domain disable written while a decision is in progress
task automatic sched_disable_in_decision();
  logic [31:0] bits;
  logic [31:0] previous;
  int unsigned late_starts = 0;
  $display("[%0t] disable during a decision", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), all_arrays());
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  for (int offset = 0; offset < 12; offset++) begin
    wr(greg(REG_ARRAY_DUE), domain_arrays(3));
    wr(dreg(3, REG_DCTRL), dctrl_value(1, 0, 1, 8));
    cycles(offset);
    wr(dreg(3, REG_DCTRL), dctrl_value(0, 0, 1, 8));

    // From here on no array may enter flight
    rd(greg(REG_ARRAY_INFLIGHT), previous);
    for (int i = 0; i < 400; i++) begin
      rd(greg(REG_ARRAY_INFLIGHT), bits);
      if ((bits & ~previous) != 0) begin
        late_starts++;
        fail($sformatf(
             "offset %0d: arrays %08h entered flight after the disable", offset, bits & ~previous));
      end
      previous = bits;
      if (bits == 0) break;
    end
    if (bits != 0) fail($sformatf("offset %0d: %08h still in flight after disable", offset, bits));
  end
  $display("%0d late STARTs over 12 offsets", late_starts);
  quiesce();
endtask

// Soft disable aborts only the affected arrays
task automatic sched_soft_disable();
  logic [31:0] status;
  logic [31:0] bits;
  $display("[%0t] soft disable of one domain and one array", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), domain_arrays(2) | domain_arrays(5) | 32'h1 << 16);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) wr(dreg(d, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(2, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(dreg(5, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(dreg(7, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_ARRAY_DUE), domain_arrays(2) | domain_arrays(5) | 32'h1 << 16);
  wr(greg(REG_CTRL), ctrl_value(1, 8));
  wait_inflight(domain_arrays(2) | domain_arrays(5) | 32'h1 << 16, 1'b1, 5000, "six runs");
  cycles(300);
  wr(dreg(2, REG_DCTRL), dctrl_value(0, 0, 1, 8));
  wr(greg(REG_ARRAY_EN), domain_arrays(2) | domain_arrays(5) | 32'h1 << 17);
  wait_inflight(all_arrays(), 1'b0, 20_000, "all runs end");
  host.check(dreg(2, REG_ABORT_COUNT), 32'd2, '1, "domain 2 aborts");
  host.check(dreg(2, REG_RUN_COUNT), 32'd0, '1, "domain 2 runs");
  host.check(dreg(5, REG_ABORT_COUNT), 32'd0, '1, "domain 5 aborts");
  host.check(dreg(5, REG_RUN_COUNT), 32'd2, '1, "domain 5 runs");
  host.check(dreg(7, REG_ABORT_COUNT), 32'd1, '1, "domain 7 aborts");
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    logic [1:0] outcome = domain_arrays(
        2
    ) [k] || k == 16 ? 2'd3 : (domain_arrays(
        5
    ) [k] ? 2'd1 : 2'd0);
    rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
    if (status[3:2] != outcome || (outcome == 2'd3 && status[6:4] != 3'd2))
      fail($sformatf("array %0d ARRAY_STATUS %08h, outcome %0d expected", k, status, outcome));
  end
  quiesce();
endtask

// Mission-write aborts: due set again, retried, starved at STARVE_LIMIT
task automatic sched_starve_and_due();
  int unsigned k = 9;
  int unsigned d = DOMAIN[k];
  logic [31:0] bits;
  logic [31:0] status;
  logic [31:0] data;
  $display("[%0t] START clears due, mission-write aborts set it again", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), 32'h1 << k);
  wr(dreg(d, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, 1, 3));
  wr(dreg(d, REG_IRQ_ENABLE), 32'h2);
  wr(greg(REG_ARRAY_DUE), 32'h1 << k);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  wait_inflight(32'h1 << k, 1'b1, 5000, "run starts");
  rd(greg(REG_ARRAY_DUE), bits);
  if (bits[k]) fail("due bit still set after START");

  // A soft abort leaves the due bit clear, so no retry
  wr(greg(REG_ARRAY_EN), 32'h0);
  wait_inflight(32'h1 << k, 1'b0, 5000, "soft abort");
  wr(greg(REG_ARRAY_EN), 32'h1 << k);
  cycles(200);
  rd(greg(REG_ARRAY_INFLIGHT), bits);
  rd(greg(REG_ARRAY_DUE), data);
  if (bits[k] || data[k])
    fail($sformatf("after a soft abort: in flight %0d due %0d", bits[k], data[k]));

  // Mission writes abort every run, the array is retried and starves
  wr(greg(REG_ARRAY_DUE), 32'h1 << k);
  traffic[k] = make_traffic(TRAFFIC_HOLD, 20, 1000);
  cycles(20_000);
  rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
  rd(dreg(d, REG_ABORT_COUNT), data);
  $display("array %0d under mission writes: ARRAY_STATUS %08h, %0d aborts", k, status, data);
  if (!status[19]) fail("array not starved after repeated mission-write aborts");
  if (status[27:20] < 3) fail($sformatf("CONSEC_ABORTS %0d", status[27:20]));
  if (status[3:2] == 2'd3 && status[6:4] != 3'd1) fail($sformatf("abort cause %0d", status[6:4]));
  if (data < 3) fail($sformatf("ABORT_COUNT %0d", data));
  host.check(dreg(d, REG_IRQ_STATUS), 32'h2, '1, "STARVED interrupt");
  if (irq !== 8'(1 << d)) fail($sformatf("irq_o %02h", irq));
  traffic[k] = TRAFFIC_NONE;
  cycles(100);
  wait_count(d, REG_RUN_COUNT, 1, 40_000, "RUN_COUNT after the writes stop");
  rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
  if (status[19] || status[27:20] != 0) fail($sformatf("ARRAY_STATUS %08h after a pass", status));
  quiesce();
endtask

// A domain returning from idle shares with the busy one and does not shut it out
task automatic sched_idle_return();
  longint unsigned busy_a;
  longint unsigned busy_b;
  real share_a;
  $display("[%0t] idle domain returning", $time);
  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), all_arrays());
  wr(dreg(4, REG_PERIOD), 32'h0);
  wr(dreg(6, REG_PERIOD), 32'h0);
  wr(dreg(4, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_CTRL), ctrl_value(1, 1));
  cap_limit = 1;
  cycles(100_000);
  monitor_start();
  wr(dreg(6, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  cycles(60_000);
  monitor_stop();
  busy_a  = busy_time[8] + busy_time[9];
  busy_b  = busy_time[12] + busy_time[13];
  share_a = busy_a + busy_b == 0 ? 0.0 : 100.0 * real'(busy_a) / real'(busy_a + busy_b);
  $display("after domain 6 returns: domain 4 share %.1f%%, domain 6 share %.1f%%", share_a,
           100.0 - share_a);
  figure("idle_return_busy_domain_share", $sformatf("%.1f", share_a), "50+-15",
         share_a >= 35.0 && share_a <= 65.0);
  quiesce();
endtask

// A small AGE_LIMIT overrides the weights, compared with the scheduler model
task automatic sched_small_age_limit();
  longint unsigned window = 200_000;
  longint unsigned starts[OBM_NUM_DOMAINS] = '{default: 0};
  longint unsigned busy[OBM_NUM_DOMAINS];
  longint unsigned total = 0;
  obm_tb_pkg::obm_sched_model model = new(NUM_ARRAYS, DEPTH, DOMAIN);
  $display("[%0t] AGE_LIMIT 1 with one weight-16 and seven weight-1 domains", $time);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    model.weight[d] = d == 7 ? 16 : 1;
    model.domain_enable[d] = 1'b1;
    busy[d] = 0;
  end
  model.cap = 4;
  model.age_limit = 1;
  model.run_saturated(window);
  start_clean();
  wait_settled();
  wr(greg(REG_SCHED_CFG), 32'h0000_0001);
  wr(greg(REG_ARRAY_EN), all_arrays());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++)
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, d == 7 ? 16 : 1, 8));
  cap_limit   = 4;
  monitor_gap = 27;
  monitor_start();
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  cycles(window);
  monitor_stop();
  monitor_gap = 0;
  foreach (busy_time[k]) begin
    busy[DOMAIN[k]] += busy_time[k];
    starts[DOMAIN[k]] += flight_starts[k];
  end
  foreach (busy[d]) total += busy[d];
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    real measured = total == 0 ? 0.0 : 100.0 * real'(busy[d]) / real'(total);
    $display(
        "domain %0d weight %0d: in-flight share %.2f%%, %0d runs started, model %.2f%% and %0d runs",
        d, d == 7 ? 16 : 1, measured, starts[d], model.share(d), model.runs[d]);
    if (measured - model.share(d) > 5.0 || model.share(d) - measured > 5.0)
      fail($sformatf(
           "domain %0d share %.2f%% at AGE_LIMIT 1, model %.2f%%", d, measured, model.share(d)));
  end
  quiesce();
endtask

task automatic test_sched();
  string only;
  if (!$value$plusargs("only=%s", only)) only = "";
  if (only == "" || only == "restore") sched_settle_and_restore();
  if (only == "" || only == "period") sched_short_period();
  if (only == "" || only == "decision") sched_disable_in_decision();
  if (only == "" || only == "disable") sched_soft_disable();
  if (only == "" || only == "starve") sched_starve_and_due();
  if (only == "" || only == "idle") sched_idle_return();
  if (only == "" || only == "aging") sched_small_age_limit();
endtask

// Same-cycle meetings of software and hardware on one register. Runs of a faulty array are
// started by ARRAY_DUE writes with nothing else running, so the fail event of each run comes a
// fixed number of cycles after its write, and the log timestamp confirms the cycle. Reads aimed
// around an event find the cycle at whose end a register changes. The cycle in which an APB
// write acts is found from irq_o, which falls after a W1C as it rises after an event.
longint signed stamp_origin;
longint signed run_delay;
longint signed write_latency = 1;
longint signed irq_rise[OBM_NUM_DOMAINS];
longint signed irq_fall[OBM_NUM_DOMAINS];
logic [OBM_NUM_DOMAINS-1:0] irq_seen;

// Record the cycle of every irq_o edge
always @(negedge clk) begin
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    if (irq[d] === 1'b1 && irq_seen[d] !== 1'b1) irq_rise[d] = interval_now();
    if (irq[d] === 1'b0 && irq_seen[d] === 1'b1) irq_fall[d] = interval_now();
  end
  irq_seen = irq;
end

function automatic longint signed interval_now();
  return longint'($time / (2 * HALF_PERIOD));
endfunction

function automatic longint signed setup_interval(obm_apb_result_t result);
  return longint'(result.setup_time / (2 * HALF_PERIOD));
endfunction

// Map TIMESTAMP values to testbench cycles
task automatic sync_timestamp();
  obm_apb_result_t result;
  host.xfer(1'b0, greg(REG_TIMESTAMP), '0, 4'h0, 3'b001, result);
  stamp_origin = setup_interval(result) + 1 - longint'(result.rdata);
endtask

// Pop the whole log, returning the last timestamp
task automatic drain_log(output longint signed last_stamp, output int unsigned entries);
  logic [31:0] status;
  logic [31:0] stamp;
  last_stamp = -1;
  entries = 0;
  rd(greg(REG_LOG_STATUS), status);
  while (status[4:0] != 0) begin
    rd(greg(REG_LOG_ENTRY1), stamp);
    last_stamp = longint'(stamp);
    entries++;
    wr(greg(REG_LOG_POP), 32'h1);
    rd(greg(REG_LOG_STATUS), status);
  end
endtask

// Start one run, returning the cycle in which its fail event is expected
task automatic trigger_run(int unsigned k, output longint signed event_cycle);
  obm_apb_result_t result;
  host.xfer(1'b1, greg(REG_ARRAY_DUE), 32'h1 << k, 4'hF, 3'b001, result);
  event_cycle = setup_interval(result) + run_delay;
endtask

// Start a write so that it acts at the end of the given cycle plus an offset
task automatic aimed_write(longint signed update_cycle, int offset, logic [15:0] addr,
                           logic [31:0] data);
  longint signed   setup = update_cycle - write_latency + offset;
  obm_apb_result_t result;
  if (interval_now() >= setup) fail("aimed write too late");
  while (interval_now() < setup) @(negedge clk);
  host.align();
  host.xfer(1'b1, addr, data, 4'hF, 3'b001, result);
  if (setup_interval(result) != setup)
    fail($sformatf("aimed write set up in cycle %0d, %0d wanted", setup_interval(result), setup));
endtask

// Read with the setup phase in a given cycle, which samples the register in the next cycle
task automatic aimed_read(longint signed setup, logic [15:0] addr, output logic [31:0] data);
  obm_apb_result_t result;
  if (interval_now() >= setup) fail("aimed read too late");
  while (interval_now() < setup) @(negedge clk);
  host.align();
  host.xfer(1'b0, addr, '0, 4'h0, 3'b001, result);
  data = result.rdata;
endtask

// Find the cycle, relative to the logged event cycle, at whose end a register changes
task automatic find_update(int unsigned k, logic [15:0] addr, logic [31:0] mask,
                           input bit clear_first, output int delta);
  logic [31:0] earlier;
  logic [31:0] after;
  longint signed event_cycle;
  delta = 99;
  for (int offset = -3; offset <= 6; offset++) begin
    if (clear_first) wr(addr, mask);
    rd(addr, earlier);
    trigger_run(k, event_cycle);
    aimed_read(event_cycle + offset, addr, after);
    pass_event(event_cycle);
    cycles(50);
    if (((earlier ^ after) & mask) != 0) begin
      delta = offset;
      break;
    end
  end
  if (delta == 99) fail($sformatf("no change of 0x%04h seen around its event", addr));
endtask

// Wait until a few cycles after an event
task automatic pass_event(longint signed event_cycle);
  while (interval_now() < event_cycle + 8) @(negedge clk);
endtask

// Check that the event came in the predicted cycle, from the log or from the fail counter
task automatic confirm_event(int unsigned d, longint signed event_cycle, bit logged, string what);
  longint signed stamp;
  int unsigned   entries;
  if (!logged) return;
  drain_log(stamp, entries);
  if (entries == 0 || stamp + stamp_origin != event_cycle)
    fail($sformatf(
         "%s: %0d log entries, last in cycle %0d, one in cycle %0d predicted",
         what,
         entries,
         stamp + stamp_origin,
         event_cycle
         ));
endtask

task automatic test_collide();
  int unsigned k = 2;
  int unsigned d = DOMAIN[k];
  logic [31:0] data;
  logic [31:0] status;
  longint signed stamp;
  longint signed event_cycle;
  int unsigned entries;
  logic [7:0] mask;
  int offsets[3] = '{-1, 0, 1};
  int delta;

  start_clean();
  wait_settled();
  if (!FAIL_LOG_EN) begin
    fail("collision test needs the fail log");
    return;
  end
  mask = inject_saf(k, 1'b0);
  wr(greg(REG_ARRAY_EN), 32'h1 << k);
  wr(dreg(d, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, 1, 0));
  wr(dreg(d, REG_IRQ_ENABLE), 32'h1);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  sync_timestamp();

  // Delay from an ARRAY_DUE write to the fail event, twice to see it is fixed
  for (int i = 0; i < 2; i++) begin
    longint signed previous = run_delay;
    run_delay = 0;
    trigger_run(k, event_cycle);
    do
    rd(greg(REG_LOG_STATUS), status);
    while (status[4:0] == 0 && interval_now() < event_cycle + 100_000);
    drain_log(stamp, entries);
    run_delay = stamp + stamp_origin - event_cycle;
    $display("[%0t] fail event %0d cycles after the ARRAY_DUE write", $time, run_delay);
    if (i == 1 && run_delay != previous)
      fail($sformatf("run delay %0d then %0d", previous, run_delay));
    cycles(50);
  end

  // Cycle in which an APB write acts, from irq_o around a set and a W1C of FAIL
  begin
    longint signed   irq_lag;
    longint signed   setup;
    obm_apb_result_t result;
    find_update(k, dreg(d, REG_IRQ_STATUS), 32'h1, 1'b1, delta);
    $display("IRQ_STATUS.FAIL changes at the end of the event cycle plus %0d", delta);
    wr(dreg(d, REG_IRQ_STATUS), 32'h1);
    trigger_run(k, event_cycle);
    pass_event(event_cycle);
    irq_lag = irq_rise[d] - (event_cycle + delta + 1);
    cycles(20);
    setup = interval_now() + 5;
    while (interval_now() < setup) @(negedge clk);
    host.align();
    host.xfer(1'b1, dreg(d, REG_IRQ_STATUS), 32'h1, 4'hF, 3'b001, result);
    cycles(10);
    write_latency = irq_fall[d] - 1 - irq_lag - setup_interval(result);
    $display(
        "irq_o follows IRQ_STATUS after %0d cycles, a write acts at the end of setup cycle plus %0d",
        irq_lag, write_latency);
    // A W1C is a registered strobe, so it acts in the second access-phase cycle
    if (write_latency != 2)
      fail($sformatf(
           "a W1C acts at the end of access-phase cycle %0d, the second expected", write_latency));
  end

  // Counter clear against the increment
  find_update(k, dreg(d, REG_FAIL_COUNT), '1, 1'b0, delta);
  $display("FAIL_COUNT changes at the end of the event cycle plus %0d", delta);
  foreach (offsets[i]) begin
    trigger_run(k, event_cycle);
    aimed_write(event_cycle + delta, offsets[i], dreg(d, REG_FAIL_COUNT), 32'h0);
    pass_event(event_cycle);
    rd(dreg(d, REG_FAIL_COUNT), data);
    confirm_event(d, event_cycle, 1'b1, "FAIL_COUNT collision");
    $display("FAIL_COUNT cleared %0d cycle(s) from the increment: reads %0d", offsets[i], data);
    if (data != (offsets[i] <= 0 ? 1 : 0))
      fail($sformatf(
           "FAIL_COUNT clear at offset %0d reads %0d, %0d expected",
           offsets[i],
           data,
           offsets[i] <= 0 ? 1 : 0
           ));
    cycles(50);
  end

  // W1C of FAIL against its set
  find_update(k, dreg(d, REG_IRQ_STATUS), 32'h1, 1'b1, delta);
  foreach (offsets[i]) begin
    trigger_run(k, event_cycle);
    aimed_write(event_cycle + delta, offsets[i], dreg(d, REG_IRQ_STATUS), 32'h1);
    pass_event(event_cycle);
    rd(dreg(d, REG_IRQ_STATUS), data);
    confirm_event(d, event_cycle, 1'b1, "IRQ_STATUS collision");
    $display("IRQ_STATUS.FAIL cleared %0d cycle(s) from the set: reads %0d, irq_o %02h",
             offsets[i], data[0], irq);
    if (data[0] != (offsets[i] <= 0))
      fail($sformatf("IRQ_STATUS W1C at offset %0d reads %0d", offsets[i], data));
    if (irq[d] != data[0]) fail($sformatf("irq_o %02h with IRQ_STATUS %0d", irq, data));
    cycles(50);
  end

  // Fill the log
  drain_log(stamp, entries);
  find_update(k, greg(REG_LOG_STATUS), 32'h1F, 1'b0, delta);
  $display("LOG_STATUS.COUNT changes at the end of the event cycle plus %0d", delta);
  rd(greg(REG_LOG_STATUS), status);
  while (status[4:0] < FAIL_LOG_DEPTH) begin
    trigger_run(k, event_cycle);
    pass_event(event_cycle);
    cycles(50);
    rd(greg(REG_LOG_STATUS), status);
  end
  $display("[%0t] log full, LOG_STATUS %08h", $time, status);
  if (status != FAIL_LOG_DEPTH)
    fail($sformatf("LOG_STATUS %08h after %0d fails", status, FAIL_LOG_DEPTH));

  // Pop and push in one cycle
  trigger_run(k, event_cycle);
  aimed_write(event_cycle + delta, 0, greg(REG_LOG_POP), 32'h1);
  pass_event(event_cycle);
  rd(greg(REG_LOG_STATUS), status);
  $display("LOG_POP with a push to a full log in one cycle: LOG_STATUS %08h", status);
  if (status != FAIL_LOG_DEPTH)
    fail($sformatf(
         "LOG_STATUS %08h after pop and push in one cycle, full without overflow expected", status
         ));
  cycles(50);

  // Dropped push, then OVERFLOW cleared in the cycle of another dropped push
  find_update(k, greg(REG_LOG_STATUS), 32'h100, 1'b1, delta);
  $display("LOG_STATUS.OVERFLOW changes at the end of the event cycle plus %0d", delta);
  rd(greg(REG_LOG_STATUS), status);
  if (status != (FAIL_LOG_DEPTH | 32'h100))
    fail($sformatf("LOG_STATUS %08h after a dropped push", status));
  trigger_run(k, event_cycle);
  aimed_write(event_cycle + delta, 0, greg(REG_LOG_STATUS), 32'h100);
  pass_event(event_cycle);
  rd(greg(REG_LOG_STATUS), status);
  $display("OVERFLOW cleared in the cycle of a dropped push: LOG_STATUS %08h", status);
  if (!status[8]) fail("OVERFLOW cleared in the cycle of a dropped push reads 0");
  cycles(50);
  trigger_run(k, event_cycle);
  aimed_write(event_cycle + delta, 1, greg(REG_LOG_STATUS), 32'h100);
  pass_event(event_cycle);
  rd(greg(REG_LOG_STATUS), status);
  if (status[8]) fail("OVERFLOW cleared just after a dropped push reads 1");
  cycles(50);

  // Pop one cycle after a dropped push
  trigger_run(k, event_cycle);
  aimed_write(event_cycle + delta, 1, greg(REG_LOG_POP), 32'h1);
  pass_event(event_cycle);
  rd(greg(REG_LOG_STATUS), status);
  $display("LOG_POP one cycle after a dropped push: LOG_STATUS %08h", status);
  if (status != (FAIL_LOG_DEPTH - 1 | 32'h100))
    fail($sformatf("LOG_STATUS %08h after a pop following a dropped push", status));
  drain_log(stamp, entries);
  if (entries != FAIL_LOG_DEPTH - 1) fail($sformatf("%0d entries drained", entries));
  wr(dreg(d, REG_DCTRL), dctrl_value(0, 0, 1, 0));
  quiesce();
  obm_tb_pkg::rams[k].clear_faults();
endtask

// Full build, seen from the root monitor

// Stop testing and wait for every terminal event
task automatic full_drain(int unsigned limit = 40_000);
  longint unsigned start = cycle;
  logic [31:0] status;
  wr(greg(REG_CTRL), ctrl_value(0, root_cap));
  while (root_in_flight_count != 0 && cycle - start < limit) cycles(16);
  if (root_in_flight_count != 0)
    fail($sformatf(
         "%0d arrays still in flight %0d cycles after the disable", root_in_flight_count, limit));
  rd(greg(REG_STATUS), status);
  if (status[7:0] != 0) fail($sformatf("STATUS.IN_FLIGHT %0d after the drain", status[7:0]));
endtask

// Saturated demand on every array, shares against the weights and the scheduler model
task automatic full_saturated(int unsigned cap, longint unsigned window, real model_tolerance,
                              string name);
  obm_tb_pkg::obm_sched_model model = new(NUM_ARRAYS, DEPTH, DOMAIN);
  longint unsigned busy[OBM_NUM_DOMAINS];
  longint unsigned total_busy = 0;
  longint unsigned done_total = 0;
  longint unsigned model_runs = 0;
  int unsigned weight_sum = 0;

  // Predict
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    model.weight[d] = FULL_WEIGHT[d];
    model.domain_enable[d] = 1'b1;
    weight_sum += FULL_WEIGHT[d];
  end
  model.cap = cap;
  model.set_levels(ROOT_LEVELS);
  model.run_saturated(window);
  foreach (model.runs[d]) model_runs += model.runs[d];
  $display("[%0t] %s: model predicts %0d runs in %0d cycles at cap %0d, at most %0d in flight",
           $time, name, model_runs, window, cap, model.max_in_flight);

  // Run
  start_clean();
  wait_settled();
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, FULL_WEIGHT[d], 8));
  end
  root_cap = cap;
  root_clear();
  wr(greg(REG_CTRL), ctrl_value(1, cap));
  for (int step = 0; step < 10; step++) begin
    cycles(window / 10);
    $display("[%0t] %s at cycle %0d of %0d, %0d in flight, at most %0d", $time, name,
             (step + 1) * (window / 10), window, root_in_flight_count, root_max_in_flight);
  end
  root_domain_busy(busy);
  foreach (busy[d]) begin
    total_busy += busy[d];
    done_total += root_done[d];
  end

  // Compare
  $display("in-flight cycles over all arrays %0d of %0d slot cycles at cap %0d", total_busy,
           cap * window, cap);
  figure($sformatf("%s_max_in_flight", name), $sformatf("%0d", root_max_in_flight), $sformatf(
         "%0d", cap), root_max_in_flight == cap);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    real target = 100.0 * real'(FULL_WEIGHT[d]) / real'(weight_sum);
    real measured = total_busy == 0 ? 0.0 : 100.0 * real'(busy[d]) / real'(total_busy);
    real diff = measured - target;
    real off_model = measured - model.share(d);
    $display(
        "domain %0d, %2d arrays, weight %0d: in-flight share %6.2f%%, model %6.2f%%, %0d runs, model %0d",
        d, FULL_DOMAIN_SIZE[d], FULL_WEIGHT[d], measured, model.share(d), root_done[d],
        model.runs[d]);
    figure($sformatf("%s_share_d%0d", name, d), $sformatf("%.2f", measured), $sformatf(
           "%.2f+-5", target), diff <= 5.0 && diff >= -5.0);
    if (off_model > model_tolerance || off_model < -model_tolerance)
      fail($sformatf("domain %0d share %.2f%%, model %.2f%%", d, measured, model.share(d)));
  end
  $display("%0d runs completed in the window, model %0d", done_total, model_runs);
  if (done_total * 100 < model_runs * 97 || done_total * 100 > model_runs * 103)
    fail($sformatf("%0d runs in the window, model %0d", done_total, model_runs));
  full_drain();
  big_check_root($sformatf("%s after the drain", name));
endtask

// The one-array domain holds at most one slot, so at cap 16 its share can never pass 6.25%
// and it takes weight 1 (2.78%, 0.44 slots). The others take weights 8 down to 2 in the order
// of their size, so every domain has more than twice as many arrays as its weight asks for
// slots at cap 16 and every target can be reached.
task automatic test_full_fairness(int unsigned cap);
  longint unsigned window = cap == 1 ? 300_000 : 2_000_000;
  void'($value$plusargs("window=%d", window));
  full_saturated(cap, window, cap == 1 ? 3.0 : 2.0, $sformatf("fair_cap%0d", cap));
endtask

// Bist reset with 16 runs of the 256-word arrays dirty at cap 16
task automatic full_restore();
  logic [OBM_MAX_ARRAYS-1:0] long_arrays = '0;
  int unsigned long_count = 0;
  longint unsigned last_start = 0;
  longint unsigned start;
  int unsigned restores = 0;
  int unsigned ended;

  $display("[%0t] bist reset with 16 dirty maps at cap 16, settle window %0d cycles", $time,
           SETTLE_CYCLES);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    long_arrays[k] = DEPTH[k] == 256;
    if (long_arrays[k]) long_count++;
  end
  if (long_count != 16) begin
    fail($sformatf("%0d arrays of 256 words, the test needs 16", long_count));
    return;
  end

  // Start the 16 runs
  start_clean();
  wait_settled();
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'hFFFF_FFFF);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, FULL_WEIGHT[d], 8));
  end
  root_cap = 16;
  root_clear();
  big_write_vector(REG_ARRAY_DUE, long_arrays);
  wr(greg(REG_CTRL), ctrl_value(1, 16));
  start = cycle;
  while (root_in_flight_count < 16 && cycle - start < 5000) cycles(1);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    if (long_arrays[k] && !root_in_flight[k]) fail($sformatf("array %0d did not start", k));
    if (!long_arrays[k] && root_starts[k] != 0) fail($sformatf("array %0d started", k));
    if (root_since[k] > last_start) last_start = root_since[k];
  end

  // Reset 700 cycles after the last START, in M1 scan2 of every run
  while (cycle < last_start + 700) cycles(1);
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    int unsigned state;
    if (!long_arrays[k]) continue;
    state = obm_tb_pkg::run_map_state(DEPTH[k], 1'b0, longint'(cycle - root_since[k]), 32);
    if (state != 1)
      fail($sformatf(
           "array %0d, %0d cycles into its run, has no dirty map by the model",
           k,
           cycle - root_since[k]
           ));
  end
  $display("[%0t] bist reset %0d cycles after the last START", $time, cycle - last_start);
  @(negedge clk);
  bist_rst_n = 1'b0;
  cycles(4);
  root_clear();
  bist_rst_n = 1'b1;

  // Place demand on every array inside the settle window
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, FULL_WEIGHT[d], 8));
  end
  wr(greg(REG_CTRL), ctrl_value(1, 16));
  $display("[%0t] demand on every array, %0d in flight at the root", $time, root_in_flight_count);

  // Wait for the restores, which keep their slots until they end
  start = cycle;
  do begin
    cycles(8);
    ended = 0;
    foreach (root_restore_evt[k]) if (root_restore_evt[k].kind != EVT_RESTORING) ended++;
  end while (ended < 16 && cycle - start < 20_000);
  cycles(10_000);
  foreach (root_restoring[k]) restores += root_restoring[k];
  $display(
      "[%0t] %0d RESTORINGs, %0d restores ended, first START %0d cycles after release, at most %0d in flight",
      $time, restores, ended, root_first_start, root_max_in_flight);
  if (restores != 16) fail($sformatf("%0d RESTORING events, 16 expected", restores));
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    obm_evt_t evt = root_restore_evt[k];
    if (long_arrays[k] && root_restoring[k] != 1)
      fail($sformatf("array %0d sent %0d RESTORINGs", k, root_restoring[k]));
    if (!long_arrays[k] && root_restoring[k] != 0)
      fail($sformatf("array %0d with a clean map sent RESTORING", k));
    if (long_arrays[k] && (evt.kind != EVT_ABORTED || evt.cause != CAUSE_BIST_RESET))
      fail($sformatf("restore of array %0d ended with %s cause %0d", k, evt.kind.name(), evt.cause
           ));
  end
  if (root_max_in_flight > 16)
    fail($sformatf("%0d arrays in flight after release at cap 16", root_max_in_flight));
  if (root_first_start < longint'(SETTLE_CYCLES))
    fail($sformatf("first START %0d cycles after release", root_first_start));
  full_drain();
  big_check_root("restore after the drain");
endtask

task automatic test_full_restore();
  if (!build_is_full(BUILD)) fail("the restore test needs a full build");
  else full_restore();
endtask

// Other radices: a short saturated run, then 16 RESTORINGs meeting in the tree
task automatic test_full_radix();
  longint unsigned window = 100_000;
  void'($value$plusargs("window=%d", window));
  $display("radix %0d, %0d tree levels", RADIX, ROOT_LEVELS);
  full_saturated(16, window, 3.0, $sformatf("radix%0d_cap16", RADIX));
  if (!build_is_full(BUILD)) fail("the restore case needs a full build");
  else full_restore();
endtask
