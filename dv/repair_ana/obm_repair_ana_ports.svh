// Stream driver and table port users of the testbench

int last_wait = 0;

// Directed code runs one time unit after the clock edge and drives with blocking
// assignments. Two nonblocking assignments to one signal in one time step of a task can be
// committed out of order by the simulator, so they are avoided.

// Let the new record settle, then check that fs_ready_o did not follow it
task automatic check_ready_steady(logic ready_before);
  #1;
  if (fs_ready !== ready_before) fail("fs_ready_o changed with the record presented in its cycle");
endtask

// Present one record and wait until it is taken
task automatic send(int kind, int mem, int addr = 0, word_t mask = '0, int tag = -1);
  logic ready_before = fs_ready;
  fs_valid = 1'b1;
  fs_kind  = 2'(kind);
  fs_mem   = OBR_MEM_W'(mem);
  fs_addr  = OBR_ADDR_W'(addr);
  fs_mask  = MAX_W'(mask);
  fs_tag   = tag;
  check_ready_steady(ready_before);
  last_wait = 0;
  while (!(fs_ready && rst_n)) begin
    @(posedge clk);
    #1;
    last_wait++;
  end
  @(posedge clk);
  #1;
  fs_valid = 1'b0;
endtask

task automatic idle(int cycles);
  repeat (cycles) begin
    @(posedge clk);
    #1;
  end
endtask

// Loader port: one access at a time, held until granted
ana_port_op ldr_queue[$];
ana_port_op ldr_current = null;
bit ldr_reading = 1'b0;

initial begin
  ldr_port.req = 1'b0;
  ldr_port.we = 1'b0;
  ldr_port.addr = '0;
  ldr_port.wdata = '0;
  win_port.req = 1'b0;
  win_port.we = 1'b0;
  win_port.addr = '0;
  win_port.wdata = '0;
end

always @(posedge clk) begin
  if (!rst_n) begin
    ldr_port.req <= 1'b0;
    ldr_current = null;
    ldr_reading = 1'b0;
  end else begin
    // Finish the access under way
    if (ldr_reading) begin
      ldr_current.rdata = ldr_port.rdata;
      ldr_current.done = 1'b1;
      ldr_current = null;
      ldr_reading = 1'b0;
    end else if (ldr_current != null && ldr_port.gnt) begin
      ldr_port.req <= 1'b0;
      if (ldr_current.we) begin
        ldr_current.done = 1'b1;
        ldr_current = null;
      end else begin
        ldr_reading = 1'b1;
      end
    end

    // Start the next one
    if (ldr_current == null && ldr_queue.size() > 0) begin
      ldr_current = ldr_queue.pop_front();
      ldr_port.req <= 1'b1;
      ldr_port.we <= ldr_current.we;
      ldr_port.addr <= AW'(ldr_current.mem);
      ldr_port.wdata <= ldr_current.row;
    end
  end
end

task automatic ldr_access(ana_port_op op);
  ldr_queue.push_back(op);
  while (!op.done) idle(1);
endtask

task automatic preload(int mem, obr_row_t row);
  ana_port_op op = new(1'b1, mem, row);
  ldr_access(op);
  ref_model.preload(mem, row);
endtask

// Window reader: queued reads plus random ones at win_permille per cycle
int win_queue[$];
int win_permille = 0;
bit win_busy = 1'b0;
int unsigned win_reads = 0;

always @(posedge clk) begin
  if (!rst_n) begin
    win_port.req <= 1'b0;
    win_busy = 1'b0;
  end else begin
    if (win_busy && win_port.gnt) begin
      win_port.req <= 1'b0;
      win_busy = 1'b0;
      win_reads++;
    end
    if (!win_busy && win_queue.size() == 0 && win_permille > 0 && prng.below(1000) < win_permille)
      win_queue.push_back(prng.below(NUM_MEMS));
    if (!win_busy && win_queue.size() > 0) begin
      win_busy = 1'b1;
      win_port.req  <= 1'b1;
      win_port.we   <= 1'b0;
      win_port.addr <= AW'(win_queue.pop_front());
    end
  end
end
