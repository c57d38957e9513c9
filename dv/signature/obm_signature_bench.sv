// Signature unit bench for one width

module obm_signature_bench
  import obm_pkg::*;
  import obm_signature_model_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter bit EXTENDED_EN = 1'b1,
    parameter int unsigned RUNS = 400,
    parameter int unsigned SEED = 1
) (
    input  logic        clk,
    output logic        done,
    output int unsigned errors
);

  localparam int unsigned DEPTH = 64;
  localparam int unsigned AW = $clog2(DEPTH);

  logic rst_n;

  obm_test_if #(
      .AW(AW),
      .W (WIDTH)
  ) test_if ();

  obm_sig_if sig_if ();

  obm_signature #(
      .WIDTH      (WIDTH),
      .EXTENDED_EN(EXTENDED_EN)
  ) u_dut (
      .clk_i (clk),
      .rst_ni(rst_n),
      .test  (test_if.mon),
      .sig   (sig_if.sig)
  );

  // Unused request side
  assign test_if.req_valid = 1'b0;
  assign test_if.req_write = 1'b0;
  assign test_if.req_addr  = '0;
  assign test_if.req_down  = 1'b0;
  assign test_if.req_tag   = '0;
  assign test_if.grant     = 1'b0;

  obm_prng            prng;
  obm_signature_model model;

  // Scenario counters
  int unsigned        runs_clean;
  int unsigned        runs_faulty;
  int unsigned        runs_failed;
  int unsigned        stops;
  int unsigned        restarts;
  int unsigned        discarded;
  int unsigned        cycles;

  string              name = $sformatf("w%0d%s", WIDTH, EXTENDED_EN ? "" : "-base");

  function automatic void error(string message);
    errors++;
    if (errors <= 10) $display("ERROR %s: %s", name, message);
    obm_tb_pkg::stop_at_error($sformatf("TEST FAILED: signature, %s stopped at its first error",
                                        name));
  endfunction

  // Drive one cycle and check the unit against the model
  task automatic cycle(bit start, bit stop, bit valid, obm_tag_t tag, word_t data);
    bit expected_busy;
    @(negedge clk);
    if (rst_n) begin
      if (sig_if.fail_mask !== model.mask) begin
        error($sformatf("fail mask %b, model %b", sig_if.fail_mask, model.mask));
      end
      if (sig_if.first_pair !== obm_cmp_e'(model.first_pair())) begin
        error($sformatf("first pair %0d, model %0d", sig_if.first_pair, model.first_pair()));
      end
    end
    sig_if.start = start;
    sig_if.stop = stop;
    test_if.rd_valid = valid;
    test_if.rd_tag = tag;
    test_if.rd_data = data[WIDTH-1:0];
    #1;
    expected_busy = model.busy(start, stop, valid, tag);
    if (rst_n && sig_if.busy !== expected_busy) begin
      error($sformatf("busy %b, model %b", sig_if.busy, expected_busy));
    end
    if (rst_n) model.step(start, stop, valid, tag, data);
    else model.reset();
    cycles++;
  endtask

  task automatic idle();
    cycle(1'b0, 1'b0, 1'b0, '0, prng.word(WIDTH));
  endtask

  // Fetch or uncompressed read with junk data
  task automatic junk_read();
    obm_tag_t tag;
    tag = obm_tag_t'(prng.next());
    tag.compress = 1'b0;
    cycle(1'b0, 1'b0, 1'b1, tag, prng.word(WIDTH));
  endtask

  // Compressed reads that must be ignored after a stop
  task automatic stale_reads(int unsigned count);
    obm_tag_t tag;
    for (int unsigned k = 0; k < count; k++) begin
      tag = obm_tag_t'(prng.next());
      tag.compress = 1'b1;
      tag.sig = obm_sig_e'(prng.below(10));
      cycle(1'b0, 1'b0, 1'b1, tag, prng.word(WIDTH));
      discarded++;
    end
  endtask

  task automatic gaps();
    int unsigned count = prng.below(4) == 0 ? prng.below(4) : 0;
    for (int unsigned k = 0; k < count; k++) begin
      if (prng.below(2) == 0) idle();
      else junk_read();
    end
  endtask

  // One run over a random image, optionally faulty, stopped or restarted
  task automatic run_once();
    int unsigned words = prng.below(8) == 0 ? 64 : 1 + prng.below(16);
    bit extended = prng.below(2) == 1;
    bit faulty = prng.below(3) == 0;
    bit interrupt = prng.below(5) == 0;
    int unsigned interrupt_at;
    int unsigned issued = 0;
    word_t image[];
    obm_sig_e order[$];
    obm_tag_t tag;
    word_t data;
    bit start_with_read = prng.below(4) == 0;

    image = new[words];
    foreach (image[k]) image[k] = prng.word(WIDTH);
    order = extended ?
    '{SIG_S1, SIG_S1B, SIG_S2, SIG_S2B, SIG_S3, SIG_S4, SIG_S4B, SIG_S5, SIG_S5B, SIG_S6}
    :
    '{SIG_S1, SIG_S2, SIG_S3, SIG_S4, SIG_S5, SIG_S6};
    interrupt_at = prng.below(words * order.size());

    // Start, sometimes beside a read left from the previous run
    if (start_with_read) begin
      tag = obm_tag_t'(prng.next());
      tag.compress = 1'b1;
      tag.last = 1'b1;
      cycle(1'b1, 1'b0, 1'b1, tag, prng.word(WIDTH));
      discarded++;
    end else begin
      cycle(1'b1, 1'b0, 1'b0, '0, '0);
    end

    foreach (order[s]) begin
      for (int unsigned i = 0; i < words; i++) begin
        int unsigned address = (order[s] >= SIG_S4) ? words - 1 - i : i;
        gaps();
        if (interrupt && issued == interrupt_at) begin
          if (prng.below(2) == 0) begin
            cycle(1'b0, 1'b1, 1'b0, '0, '0);
            stops++;
            stale_reads(prng.below(4));
          end else begin
            restarts++;
          end
          return;
        end
        data = image[address];
        if (obm_signature_model::inverted(order[s])) data = ~data & word_t'({WIDTH{1'b1}});
        if (faulty && prng.below(words * order.size()) == 0) begin
          data[prng.below(WIDTH)] ^= 1'b1;
        end
        tag = '0;
        tag.compress = 1'b1;
        tag.last = i == words - 1;
        tag.sig = order[s];
        cycle(1'b0, 1'b0, 1'b1, tag, data);
        issued++;
      end
    end

    // Let the last compare complete
    idle();
    idle();
    if (model.mask != '0) runs_failed++;
    if (faulty) runs_faulty++;
    else begin
      runs_clean++;
      if (model.mask != '0) error("fault-free run failed in the model");
      if (sig_if.fail_mask != '0) error("fault-free run failed");
    end
  endtask

  initial begin
    done   = 1'b0;
    errors = 0;
    name   = $sformatf("w%0d", WIDTH);
    if (!EXTENDED_EN) name = {name, "-base"};
    prng = new(SEED);
    model = new(WIDTH, EXTENDED_EN);
    sig_if.start = 1'b0;
    sig_if.stop = 1'b0;
    test_if.rd_valid = 1'b0;
    test_if.rd_tag = '0;
    test_if.rd_data = '0;

    // Reset, then reads that arrive before any start
    rst_n = 1'b0;
    repeat (3) idle();
    rst_n = 1'b1;
    stale_reads(3);

    for (int unsigned r = 0; r < RUNS; r++) begin
      // Bist reset in mid-run once
      if (r == RUNS / 2) begin
        fork
          run_once();
          begin
            repeat (prng.below(40) + 5) @(posedge clk);
            @(negedge clk);
            rst_n = 1'b0;
            @(negedge clk);
            @(negedge clk);
            rst_n = 1'b1;
          end
        join
      end else begin
        run_once();
      end
      if ((r + 1) % 100 == 0) begin
        $display("%s: %0d runs, %0d compares, %0d mismatches, %0d errors", name, r + 1,
                 model.compares, model.mismatches, errors);
      end
    end

    $display(
        "%s: clean %0d, faulty %0d, failed %0d, stops %0d, restarts %0d, discarded %0d, cycles %0d",
        name, runs_clean, runs_faulty, runs_failed, stops, restarts, discarded, cycles);
    if (runs_clean == 0 || runs_failed == 0 || stops == 0 || restarts == 0 || discarded == 0) begin
      error("a scenario was never exercised");
    end
    done = 1'b1;
  end

endmodule
