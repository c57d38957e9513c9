// Root monitor of the test network

localparam int unsigned ROOT_LEVELS = obm_tree_levels(NUM_ARRAYS, RADIX);
localparam int unsigned SETTLE_CYCLES = 2 * NUM_ARRAYS + 4 * ROOT_LEVELS + 16;

int unsigned root_cap = OBM_MAX_ARRAYS;
bit root_trace;

// Per array
int unsigned root_starts[NUM_ARRAYS];
int unsigned root_restoring[NUM_ARRAYS];
int unsigned root_terminals[NUM_ARRAYS];
bit root_in_flight[NUM_ARRAYS];
bit root_from_restore[NUM_ARRAYS];
longint unsigned root_since[NUM_ARRAYS];
longint unsigned root_busy[NUM_ARRAYS];
obm_evt_t root_last_evt[NUM_ARRAYS];
obm_evt_t root_restore_evt[NUM_ARRAYS];

// Whole block
int unsigned root_in_flight_count;
int unsigned root_max_in_flight;
longint unsigned root_after_release;
longint signed root_first_start;
int unsigned root_back_to_back;
bit root_evt_before;

// Per domain, terminal events by kind and outcome
int unsigned root_done[OBM_NUM_DOMAINS];
int unsigned root_aborted[OBM_NUM_DOMAINS];
int unsigned root_parked[OBM_NUM_DOMAINS];
int unsigned root_failed[OBM_NUM_DOMAINS];
int unsigned root_cause[OBM_NUM_DOMAINS][8];

// Forget the counts, keep the in-flight state of the design
task automatic root_clear();
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    root_starts[k] = 0;
    root_restoring[k] = 0;
    root_terminals[k] = 0;
    root_busy[k] = 0;
    root_since[k] = cycle;
    root_restore_evt[k] = '0;
  end
  for (int d = 0; d < OBM_NUM_DOMAINS; d++) begin
    root_done[d] = 0;
    root_aborted[d] = 0;
    root_parked[d] = 0;
    root_failed[d] = 0;
    for (int c = 0; c < 8; c++) root_cause[d][c] = 0;
  end
  root_max_in_flight = root_in_flight_count;
  root_back_to_back  = 0;
endtask

// In-flight cycles of each domain up to now, open periods included
function automatic void root_domain_busy(output longint unsigned busy[OBM_NUM_DOMAINS]);
  foreach (busy[d]) busy[d] = 0;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    busy[DOMAIN[k]] += root_busy[k];
    if (root_in_flight[k]) busy[DOMAIN[k]] += cycle - root_since[k];
  end
endfunction

function automatic void root_open(int unsigned k, bit restore);
  root_in_flight[k] = 1'b1;
  root_from_restore[k] = restore;
  root_since[k] = cycle;
  root_in_flight_count++;
  if (root_in_flight_count > root_max_in_flight) root_max_in_flight = root_in_flight_count;
endfunction

function automatic void root_event(obm_evt_t evt);
  int unsigned k = evt.array;
  int unsigned d;
  if (k >= NUM_ARRAYS) begin
    fail($sformatf("event %s for absent array %0d", evt.kind.name(), k));
    return;
  end
  d = DOMAIN[k];
  if (root_trace)
    $display(
        "[%0t] root: %s array %0d cause %0d mask %02h",
        $time,
        evt.kind.name(),
        k,
        evt.cause,
        evt.fail_mask
    );
  if (evt.fail != (evt.fail_mask != 0))
    fail($sformatf(
         "array %0d %s fail bit %0d with mask %02h", k, evt.kind.name(), evt.fail, evt.fail_mask));

  // RESTORING opens an in-flight period inside the settle window only
  if (evt.kind == EVT_RESTORING) begin
    root_restoring[k]++;
    if (evt.cause != CAUSE_BIST_RESET)
      fail($sformatf("RESTORING of array %0d with cause %0d", k, evt.cause));
    if (root_after_release >= SETTLE_CYCLES)
      fail($sformatf(
           "RESTORING of array %0d in cycle %0d after release, settle window %0d",
           k,
           root_after_release,
           SETTLE_CYCLES
           ));
    if (root_in_flight[k]) fail($sformatf("RESTORING of array %0d already in flight", k));
    else root_open(k, 1'b1);
    return;
  end

  // Terminal events
  if (!root_in_flight[k]) begin
    fail($sformatf("%s of array %0d, which is not in flight", evt.kind.name(), k));
    return;
  end
  case (evt.kind)
    EVT_DONE: begin
      root_done[d]++;
      if (evt.cause != CAUSE_NONE)
        fail($sformatf("DONE of array %0d with cause %0d", k, evt.cause));
      if (root_from_restore[k]) fail($sformatf("DONE of array %0d ends a restore", k));
    end
    EVT_ABORTED: begin
      root_aborted[d]++;
      root_cause[d][evt.cause]++;
      if (root_from_restore[k] && !(evt.cause inside {CAUSE_BIST_RESET, CAUSE_MISSION_RESET}))
        fail($sformatf("restore of array %0d ends ABORTED with cause %0d", k, evt.cause));
    end
    default: begin
      root_parked[d]++;
      root_cause[d][evt.cause]++;
      if (evt.cause != CAUSE_STALLED)
        fail($sformatf("PARKED of array %0d with cause %0d", k, evt.cause));
    end
  endcase
  if (evt.fail) root_failed[d]++;
  root_terminals[k]++;
  root_last_evt[k] = evt;
  if (root_from_restore[k]) root_restore_evt[k] = evt;
  root_in_flight[k] = 1'b0;
  root_busy[k] += cycle - root_since[k];
  root_in_flight_count--;
endfunction

function automatic void root_start(obm_cmd_t cmd);
  int unsigned k = cmd.array;
  if (k >= NUM_ARRAYS) begin
    fail($sformatf("START to absent array %0d", k));
    return;
  end
  if (root_trace) $display("[%0t] root: START array %0d mode %0d", $time, k, cmd.mode);
  root_starts[k]++;
  if (root_first_start < 0) root_first_start = longint'(root_after_release);
  if (root_after_release < SETTLE_CYCLES)
    fail($sformatf(
         "START to array %0d in cycle %0d after release, settle window %0d",
         k,
         root_after_release,
         SETTLE_CYCLES
         ));
  if (root_in_flight[k]) begin
    fail($sformatf("second START to array %0d in flight", k));
    return;
  end
  root_open(k, 1'b0);
  if (root_in_flight_count > root_cap)
    fail($sformatf(
         "START to array %0d makes %0d in flight, cap %0d", k, root_in_flight_count, root_cap));
endfunction

// Sample the root links at every rising edge, the terminal event before the START
always @(posedge clk) begin
  if (bist_rst_n !== 1'b1) begin
    // Drop the runs, which a bist reset ends without an event
    if (root_in_flight_count != 0)
      for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
        if (root_in_flight[k]) root_busy[k] += cycle - root_since[k];
        root_in_flight[k] = 1'b0;
      end
    root_in_flight_count = 0;
    root_after_release = 0;
    root_first_start = -1;
    root_evt_before = 1'b0;
  end else begin
    if (dut.root_evt.valid === 1'b1 && dut.root_evt.ready !== 1'b1)
      fail("controller holds off an event at the root");
    if (dut.root_evt.valid === 1'b1 && dut.root_evt.ready === 1'b1) begin
      if (root_evt_before) root_back_to_back++;
      root_event(dut.root_evt.evt);
    end
    root_evt_before = dut.root_evt.valid === 1'b1;
    if (dut.root_cmd.valid === 1'b1 && dut.root_cmd.cmd.op == CMD_START)
      root_start(dut.root_cmd.cmd);
    root_after_release++;
  end
end

initial begin
  root_trace = $test$plusargs("root_trace");
  root_in_flight_count = 0;
  root_after_release = 0;
  root_first_start = -1;
  root_evt_before = 1'b0;
  for (int unsigned k = 0; k < NUM_ARRAYS; k++) begin
    root_in_flight[k] = 1'b0;
    root_from_restore[k] = 1'b0;
    root_last_evt[k] = '0;
  end
  root_clear();
end
