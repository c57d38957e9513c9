// Mapped RAM against a plain reference for one geometry

module obm_ram_bench #(
    parameter int unsigned DEPTH  = 64,
    parameter int unsigned WIDTH  = 8,
    parameter int unsigned CYCLES = 20000,
    parameter int unsigned SEED   = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned AW = $clog2(DEPTH);
  localparam int unsigned RECENT = 16;

  logic             ce;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  obm_sram_1rw #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_dut (
      .clk_i  (clk),
      .ce_i   (ce),
      .we_i   (we),
      .addr_i (addr),
      .wdata_i(wdata),
      .rdata_o(rdata)
  );

  // Reference contents, written words only
  logic [WIDTH-1:0] reference[int unsigned];
  int unsigned recent[RECENT];
  int unsigned reads_checked;
  int unsigned writes;

  obm_tb_pkg::obm_tb_prng rng = new(SEED);

  // Bias addresses towards recent writes and the bank edges
  function automatic int unsigned pick_address();
    case (rng.next() % 4)
      0: return recent[rng.below(RECENT)];
      1: return rng.below(2) ? DEPTH - 1 - rng.below(4) : rng.below(4);
      default: return rng.below(DEPTH);
    endcase
  endfunction

  initial begin
    bit read_pending;
    int unsigned read_address;
    int unsigned address;
    string name;

    name = $sformatf("%0dx%0d", DEPTH, WIDTH);
    done = 1'b0;
    errors = 0;
    reads_checked = 0;
    writes = 0;
    foreach (recent[k]) recent[k] = 0;
    ce = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;
    read_pending = 1'b0;
    read_address = 0;
    address = 0;

    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);

      read_pending = ce && !we;
      read_address = address;

      // Drive a random access
      ce = rng.below(8) != 0;
      we = rng.below(2) == 0;
      address = pick_address();
      addr = AW'(address);
      wdata = WIDTH'(rng.word(WIDTH));
      #1;

      // Check the previous read while the next access is on the pins
      if (read_pending && reference.exists(read_address)) begin
        reads_checked++;
        if (rdata !== reference[read_address]) begin
          errors++;
          if (errors <= 10) begin
            $display("ERROR %s: read of %0d returned %h, expected %h", name, read_address, rdata,
                     reference[read_address]);
          end
          obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: ram, %s stopped at cycle %0d", name,
                                              cycle));
        end
      end

      // Record the new write
      if (ce && we) begin
        reference[address] = wdata;
        recent[rng.below(RECENT)] = address;
        writes++;
      end

      if (cycle % 5000 == 4999) begin
        $display("%s: %0d cycles, %0d reads checked, %0d errors", name, cycle + 1, reads_checked,
                 errors);
      end
    end

    $display("%s: %0d writes, %0d reads checked, %0d errors", name, writes, reads_checked, errors);
    if (reads_checked < CYCLES / 10) begin
      errors++;
      $display("ERROR %s: only %0d reads checked", name, reads_checked);
      obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: ram, %s stopped", name));
    end
    done = 1'b1;
  end

endmodule
