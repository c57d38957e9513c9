// Mission master and read checker of one array

module obm_sys_agent
  import obm_pkg::*;
  import obm_sys_pkg::*;
#(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 8
) (
    input  logic                                 clk,
    input  longint unsigned                      now,
    input  int unsigned                          index,
    input  logic                                 mission_rst_n,
    input  obm_sys_traffic_t                     traffic,
    input  logic                                 stats_clear,
    input  obm_sys_access_t                      directed_access,
    input  int unsigned                          directed_count,
    output logic                                 req,
    output logic                                 we,
    output logic             [   OBM_ADDR_W-1:0] addr,
    output logic             [OBM_MAX_WIDTH-1:0] wdata,
    input  logic                                 ready,
    input  logic             [OBM_MAX_WIDTH-1:0] rdata,
    input  logic                                 rvalid,
    output int unsigned                          error_count,
    output longint unsigned                      accepted_count,
    output longint unsigned                      read_count,
    output longint unsigned                      worst_wait,
    output longint unsigned                      waited_once,
    output longint unsigned                      stall_count,
    output longint unsigned                      busy_count
);

  localparam logic [OBM_MAX_WIDTH-1:0] DATA_MASK = {OBM_MAX_WIDTH{1'b1}} >> (OBM_MAX_WIDTH - WIDTH);

  // True contents as far as the mission knows them
  logic [OBM_MAX_WIDTH-1:0] memory[DEPTH];
  bit known[DEPTH];

  // Requests not yet accepted, oldest first. Only an access of the testbench carries its
  // operation, because a random request draws one when it reaches the head.
  typedef struct packed {
    longint unsigned arrival;
    bit              directed;
    obm_sys_access_t operation;
  } request_t;

  request_t requests[$];
  int unsigned directed_taken;
  longint unsigned cycle;
  int unsigned burst_left;
  bit pending_read;
  logic [OBM_ADDR_W-1:0] pending_addr;
  bit head_drawn;
  bit reset_seen;
  bit asleep;
  longint unsigned waited;

  // Figures read by the testbench
  longint unsigned accepted;
  longint unsigned reads_checked;
  longint unsigned max_wait;
  longint unsigned wait_histogram[4];
  longint unsigned ready_low_cycles;
  longint unsigned req_cycles;
  int unsigned errors;

  assign error_count = errors;
  assign accepted_count = accepted;
  assign read_count = reads_checked;
  assign worst_wait = max_wait;
  assign waited_once = wait_histogram[1];
  assign stall_count = ready_low_cycles;
  assign busy_count = req_cycles;

  function automatic logic [OBM_MAX_WIDTH-1:0] random_word();
    logic [OBM_MAX_WIDTH-1:0] word;
    for (int i = 0; i < OBM_MAX_WIDTH; i += 32) word[i+:32] = $urandom;
    return word & DATA_MASK;
  endfunction

  function automatic bit chance(logic [9:0] rate);
    return ($urandom % 1000) < rate;
  endfunction

  function automatic void error(string text);
    errors++;
    if (errors <= 10) $display("[%0t] agent %0d ERROR: %s", $time, index, text);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: mission master %0d, stopped at %0t", index,
                                        $time));
  endfunction

  function automatic void clear_stats();
    accepted = 0;
    reads_checked = 0;
    max_wait = 0;
    foreach (wait_histogram[i]) wait_histogram[i] = 0;
    ready_low_cycles = 0;
    req_cycles = 0;
  endfunction

  initial begin
    errors = 0;
    burst_left = 0;
    pending_read = 0;
    head_drawn = 0;
    reset_seen = 0;
    asleep = 0;
    directed_taken = 0;
    clear_stats();
    foreach (known[a]) known[a] = 0;
    req = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
  end

  // Draw the operation of the request at the head of the queue
  task automatic draw_head();
    logic [OBM_ADDR_W-1:0] next_addr;
    if (requests[0].directed) begin
      we <= requests[0].operation.we;
      addr <= requests[0].operation.addr;
      wdata <= requests[0].operation.data & DATA_MASK;
      head_drawn = 1;
      return;
    end
    next_addr = chance(traffic.hot_rate) ? traffic.hot_addr : OBM_ADDR_W'($urandom % DEPTH);
    if (next_addr >= DEPTH) next_addr = OBM_ADDR_W'(DEPTH - 1);
    we <= chance(traffic.write_rate);
    addr <= next_addr;
    wdata <= random_word();
    head_drawn = 1;
  endtask

  function automatic void arrive();
    requests.push_back('{arrival: cycle, directed: 1'b0, operation: '0});
  endfunction

  // Queue an access of the testbench behind those already waiting
  function automatic void take_directed();
    if (directed_count - directed_taken > 1)
      error($sformatf("%0d accesses queued in one cycle", directed_count - directed_taken));
    requests.push_back('{arrival: cycle, directed: 1'b1, operation: directed_access});
    directed_taken = directed_count;
  endfunction

  // Check only rvalid of an idle master. The long tests of the 128-array build keep most
  // masters idle, and their full steps took a twelfth of the run time.
  always @(posedge clk) begin
    if (asleep && mission_rst_n && !stats_clear && traffic.mode == TRAFFIC_OFF &&
        directed_count == directed_taken) begin
      if (rvalid !== 1'b0) error($sformatf("rvalid %b, 0 expected", rvalid));
    end else begin
      step();
    end
  end

  task automatic step();
    // The testbench counts rising edges with a nonblocking assignment
    cycle = now + 1;
    if (stats_clear) clear_stats();

    if (!mission_rst_n) begin
      // Contents are undefined after a mission reset
      if (!reset_seen) foreach (known[a]) known[a] = 0;
      reset_seen   = 1;
      pending_read = 0;
      head_drawn   = 0;

      // Drop the random requests but present the testbench's accesses, so that one queued
      // during the reset is on the bus in the first cycle after release. A kept access
      // counts its wait from the last cycle of the reset.
      for (int i = requests.size() - 1; i >= 0; i--) begin
        if (requests[i].directed) requests[i].arrival = cycle;
        else requests.delete(i);
      end
      if (directed_count != directed_taken) take_directed();
      asleep = 0;
      if (requests.size() != 0) begin
        draw_head();
        req <= 1'b1;
      end else begin
        req <= 1'b0;
      end
    end else begin
      reset_seen = 0;

      // Check the data of the read accepted in the previous cycle
      if (rvalid !== pending_read)
        error($sformatf("rvalid %b, %0d expected", rvalid, pending_read));
      if (pending_read) begin
        reads_checked++;
        if ((rdata & ~DATA_MASK) != '0)
          error($sformatf("rdata bits above WIDTH set at %0d", pending_addr));
        if (!known[pending_addr]) begin
          memory[pending_addr] = rdata & DATA_MASK;
          known[pending_addr]  = 1;
        end else if ((rdata & DATA_MASK) !== memory[pending_addr]) begin
          error($sformatf(
                "read %0d returned %h, %h expected",
                pending_addr,
                rdata & DATA_MASK,
                memory[pending_addr]
                ));
        end
      end
      pending_read = 0;

      // Account the request of the previous cycle
      if (req) begin
        req_cycles++;
        if (ready !== 1'b1) ready_low_cycles++;
      end
      if (req && ready === 1'b1) begin
        waited = cycle - 1 - requests[0].arrival;
        void'(requests.pop_front());
        accepted++;
        if (waited > max_wait) max_wait = waited;
        wait_histogram[waited>3?3 : waited]++;
        if (we) begin
          memory[addr] = wdata & DATA_MASK;
          known[addr]  = 1;
        end else begin
          pending_read = 1;
          pending_addr = addr;
        end
        head_drawn = 0;
      end else if (req && traffic.mode == TRAFFIC_DROP && !requests[0].directed) begin
        // A dropped request is withdrawn and counts from its next presentation
        void'(requests.pop_front());
        head_drawn = 0;
      end

      // New arrivals in this cycle. The guards of chance() are nested ifs, because inside a
      // task Verilator calls a function on the right of && even when the left side is false,
      // which would draw extra random numbers and change the traffic.
      if (directed_count != directed_taken) take_directed();
      case (traffic.mode)
        TRAFFIC_HOLD, TRAFFIC_DROP: if (requests.size() == 0) if (chance(traffic.load)) arrive();
        TRAFFIC_QUEUE: if (chance(traffic.load)) arrive();
        TRAFFIC_SATURATED: if (requests.size() == 0) arrive();
        TRAFFIC_BURST: begin
          if (burst_left == 0)
            if (chance(traffic.load)) burst_left = 1 + $urandom % traffic.burst_max;
          if (burst_left != 0) begin
            arrive();
            burst_left--;
          end
        end
        default: ;
      endcase

      // Present the head of the queue
      if (requests.size() != 0) begin
        if (!head_drawn) draw_head();
        req <= 1'b1;
      end else begin
        req <= 1'b0;
      end
      asleep = requests.size() == 0 && !pending_read && traffic.mode == TRAFFIC_OFF;
    end
  endtask

endmodule
