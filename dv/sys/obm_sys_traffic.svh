// Mission path, progress and fairness targets

function automatic obm_sys_traffic_t make_traffic(
    obm_sys_traffic_e mode, int unsigned load, int unsigned write_rate = 0,
    int unsigned hot_rate = 0, int unsigned hot_addr = 0, int unsigned burst_max = 1);
  obm_sys_traffic_t t;
  t.mode = mode;
  t.load = 10'(load);
  t.write_rate = 10'(write_rate);
  t.hot_rate = 10'(hot_rate);
  t.hot_addr = 14'(hot_addr);
  t.burst_max = 8'(burst_max);
  return t;
endfunction

// Turn on every domain with saturated demand
task automatic enable_all(int unsigned cap, bit extended);
  wr(greg(REG_ARRAY_EN), all_arrays());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, extended, 1, 8));
  end
  wr(greg(REG_CTRL), ctrl_value(1, cap));
endtask

function automatic void traffic_suite();
  traffic[0] = make_traffic(TRAFFIC_HOLD, 500);
  traffic[1] = make_traffic(TRAFFIC_HOLD, 900);
  traffic[2%NUM_ARRAYS] = make_traffic(TRAFFIC_QUEUE, 900, 20);
  traffic[3%NUM_ARRAYS] = make_traffic(TRAFFIC_BURST, 50, 0, 0, 0, 64);
  if (NUM_ARRAYS < 18) return;
  traffic[4]  = make_traffic(TRAFFIC_SATURATED, 1000);
  traffic[5]  = make_traffic(TRAFFIC_QUEUE, 1000);
  traffic[6]  = make_traffic(TRAFFIC_HOLD, 900, 300);
  traffic[7]  = make_traffic(TRAFFIC_HOLD, 900, 200, 500, 5);
  traffic[8]  = make_traffic(TRAFFIC_QUEUE, 950);
  traffic[9]  = make_traffic(TRAFFIC_DROP, 900, 50);
  traffic[10] = make_traffic(TRAFFIC_QUEUE, 500, 500);
  traffic[11] = make_traffic(TRAFFIC_BURST, 20, 50, 0, 0, 128);
  traffic[12] = make_traffic(TRAFFIC_HOLD, 100, 100);
  traffic[13] = make_traffic(TRAFFIC_SATURATED, 1000, 10);
  traffic[14] = make_traffic(TRAFFIC_QUEUE, 900, 0, 900, 63);
  traffic[15] = make_traffic(TRAFFIC_HOLD, 990);
  traffic[16] = TRAFFIC_NONE;
  traffic[17] = make_traffic(TRAFFIC_QUEUE, 700, 200, 300, 99);
endfunction

// Mission path: every access waits at most one cycle over the random traffic suite
task automatic test_mission();
  longint unsigned worst = 0;
  longint unsigned accepted = 0;
  longint unsigned waited = 0;
  longint unsigned runs = 0;
  longint unsigned aborts = 0;
  logic [31:0] data;
  int unsigned phase_cycles = 150_000;
  obm_sys_traffic_e modes[NUM_ARRAYS];

  start_clean();
  wait_settled();
  traffic_suite();
  enable_all(8, 1'b0);
  cap_limit = 8;
  monitor_start();
  for (int phase = 0; phase < 4; phase++) begin
    cycles(phase_cycles / 2);
    $display("[%0t] mission traffic phase %0d at cycle %0d", $time, phase, cycle);
    cycles(phase_cycles / 2);
    case (phase)
      0: begin
        // Extended runs from here on
        for (int d = 0; d < OBM_NUM_DOMAINS; d++) wr(dreg(d, REG_DCTRL), dctrl_value(1, 1, 1, 8));
      end
      1: begin
        // Bist reset in mid-traffic, registers come back at their reset values
        monitor_stop();
        for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
          rd(dreg(d, REG_RUN_COUNT), data);
          runs += data;
          rd(dreg(d, REG_ABORT_COUNT), data);
          aborts += data;
        end
        $display("[%0t] bist reset under traffic", $time);
        bist_reset(5);
        cap_limit = NUM_ARRAYS;
        wait_settled();
        enable_all(8, 1'b1);
        monitor_start();
      end
      2: begin
        // Mission resets of two arrays in mid-traffic
        $display("[%0t] mission resets under traffic", $time);
        mission_reset(1, 3);
        mission_reset(6, 1);
        cap_limit = 8;
      end
      default: ;
    endcase
  end
  monitor_stop();
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    rd(dreg(d, REG_RUN_COUNT), data);
    runs += data;
    rd(dreg(d, REG_ABORT_COUNT), data);
    aborts += data;
  end
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    modes[k]   = traffic[k].mode;
    traffic[k] = TRAFFIC_NONE;
  end
  quiesce();
  cycles(4);

  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    $display(
        "array %2d %s: %0d accesses, %0d reads checked, %0d waited one cycle, worst %0d, %0d ready-low cycles",
        k, modes[k].name(), agent_accepted[k], agent_reads[k], agent_waited[k], agent_worst[k],
        agent_stalls[k]);
    accepted += agent_accepted[k];
    waited += agent_waited[k];
    if (agent_worst[k] > worst) worst = agent_worst[k];
  end
  $display("%0d runs completed, %0d aborted, %0d mission accesses, %0d waited one cycle", runs,
           aborts, accepted, waited);
  if (runs == 0) fail("no run completed under mission traffic");
  if (accepted == 0) fail("no mission access");
  figure("mission_max_wait", $sformatf("%0d", worst), "1", worst <= 1);
endtask

// Cycles from the in-flight bit rising to falling for one array
task automatic timed_run(int unsigned k, output longint unsigned length,
                         output logic [31:0] status);
  logic [31:0] bits;
  longint unsigned start;
  longint unsigned limit = 3_000_000;
  start = cycle;
  do rd(greg(REG_ARRAY_INFLIGHT), bits); while (!bits[k] && cycle - start < 10_000);
  if (!bits[k]) fail("run never started");
  start = cycle;
  do begin
    cycles(30);
    rd(greg(REG_ARRAY_INFLIGHT), bits);
  end while (bits[k] && cycle - start < limit);
  length = cycle - start;
  rd(greg(REG_ARRAY_STATUS + 12'(4 * k)), status);
endtask

// Progress: one 4,096-word array under 90% uniform random mission reads
task automatic test_progress();
  longint unsigned base_cycles;
  longint unsigned extended_cycles;
  logic [31:0] status;
  start_clean();
  wait_settled();
  traffic[0] = make_traffic(TRAFFIC_HOLD, 900);
  cycles(100);
  wr(greg(REG_ARRAY_EN), 32'h1);
  wr(dreg(0, REG_PERIOD), 32'hFFFF_FFFF);
  wr(dreg(0, REG_DCTRL), dctrl_value(1, 0, 1, 8));
  wr(greg(REG_ARRAY_DUE), 32'h1);
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  $display("[%0t] base run of %0d words under 90%% reads", $time, DEPTH[0]);
  timed_run(0, base_cycles, status);
  if (status[3:2] != 2'd1) fail($sformatf("base run ended with ARRAY_STATUS %08h", status));
  figure("progress_base_cycles", $sformatf("%0d", base_cycles), "650000",
         base_cycles <= 650_000 && status[3:2] == 2'd1);

  wr(dreg(0, REG_DCTRL), dctrl_value(1, 1, 1, 8));
  wr(greg(REG_ARRAY_DUE), 32'h1);
  $display("[%0t] extended run", $time);
  timed_run(0, extended_cycles, status);
  if (status[3:2] != 2'd1) fail($sformatf("extended run ended with ARRAY_STATUS %08h", status));
  figure("progress_extended_cycles", $sformatf("%0d", extended_cycles), "850000",
         extended_cycles <= 850_000 && status[3:2] == 2'd1);
  traffic[0] = TRAFFIC_NONE;
  $display("mission: %0d accesses, %0d ready-low cycles, worst wait %0d", agent_accepted[0],
           agent_stalls[0], agent_worst[0]);
  figure("progress_mission_max_wait", $sformatf("%0d", agent_worst[0]), "1", agent_worst[0] <= 1);
endtask

// Fairness: eight domains under saturated demand at cap 4 over 2,000,000 cycles
task automatic test_fairness(int unsigned mix);
  longint unsigned window = 2_000_000;
  int unsigned weights[OBM_NUM_DOMAINS];
  longint unsigned busy[OBM_NUM_DOMAINS];
  longint unsigned accesses[OBM_NUM_DOMAINS];
  longint unsigned ram_start[NUM_ARRAYS];
  longint unsigned total_busy = 0;
  longint unsigned total_accesses = 0;
  int unsigned weight_sum = 0;
  obm_tb_pkg::obm_sched_model model;
  string name;

  void'($value$plusargs("window=%d", window));
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    case (mix)
      0: weights[d] = d + 1;
      1: weights[d] = d == 7 ? 16 : 1;
      default: weights[d] = d == 0 ? 1 : 16;
    endcase
    weight_sum += weights[d];
  end
  name  = mix == 0 ? "fair_w8" : (mix == 1 ? "fair_mix1" : "fair_mix2");

  // Model prediction
  model = new(NUM_ARRAYS, DEPTH, DOMAIN);
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    model.weight[d] = weights[d];
    model.domain_enable[d] = 1'b1;
  end
  model.cap = 4;
  model.run_saturated(window);

  start_clean();
  wait_settled();
  wr(greg(REG_ARRAY_EN), all_arrays());
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    wr(dreg(d, REG_PERIOD), 32'h0);
    wr(dreg(d, REG_DCTRL), dctrl_value(1, 0, weights[d], 8));
  end
  cap_limit = 4;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++)
    ram_start[k] = obm_tb_pkg::rams[k].reads + obm_tb_pkg::rams[k].writes;

  // Poll every 30 cycles, which is fine against runs of 1,100 cycles and more and saves time
  if (!$test$plusargs("poll_gap=")) monitor_gap = 27;
  monitor_start();
  wr(greg(REG_CTRL), ctrl_value(1, 4));
  for (int step = 0; step < 10; step++) begin
    cycles(window / 10);
    $display("[%0t] %s at cycle %0d of %0d, %0d polls, at most %0d in flight", $time, name,
             (step + 1) * (window / 10), window, monitor_samples, max_in_flight);
  end
  monitor_stop();
  foreach (busy[d]) begin
    busy[d] = 0;
    accesses[d] = 0;
  end
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    busy[DOMAIN[k]] += busy_time[k];
    accesses[DOMAIN[k]] += obm_tb_pkg::rams[k].reads + obm_tb_pkg::rams[k].writes - ram_start[k];
  end
  foreach (busy[d]) begin
    total_busy += busy[d];
    total_accesses += accesses[d];
  end
  $display("in-flight cycles over all arrays %0d of %0d slot cycles at cap 4", total_busy,
           4 * window);
  if (max_in_flight != 4) fail($sformatf("at most %0d arrays in flight, cap 4", max_in_flight));
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    real target = 100.0 * real'(weights[d]) / real'(weight_sum);
    real measured = total_busy == 0 ? 0.0 : 100.0 * real'(busy[d]) / real'(total_busy);
    real by_access = total_accesses == 0 ? 0.0 : 100.0 * real'(accesses[d]) / real'(total_accesses);
    real diff = measured - target;
    $display(
        "domain %0d weight %2d: in-flight share %6.2f%%, RAM access share %6.2f%%, model %6.2f%%",
        d, weights[d], measured, by_access, model.share(d));
    figure($sformatf("%s_share_d%0d", name, d), $sformatf("%.2f", measured), $sformatf(
           "%.2f+-5", target), diff <= 5.0 && diff >= -5.0);
  end
  wr(greg(REG_CTRL), ctrl_value(0, 4));
endtask
