// Repair table port checks

module obm_repair_table_chk (
    input logic clk_i,
    input logic rst_ni,
    input logic ana_req,
    input logic ana_we,
    input logic ana_gnt,
    input logic ana_rvalid,
    input logic win_req,
    input logic win_we,
    input logic win_gnt,
    input logic win_rvalid,
    input logic ldr_req,
    input logic ldr_gnt,
    input logic ldr_we,
    input logic ldr_rvalid
);

  logic win_waited_q;
  logic ana_read_q;
  logic win_read_q;
  logic ldr_read_q;

  // Track passed-over window reads and granted reads
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      win_waited_q <= 1'b0;
      ana_read_q   <= 1'b0;
      win_read_q   <= 1'b0;
      ldr_read_q   <= 1'b0;
    end else begin
      win_waited_q <= win_req && !win_gnt;
      ana_read_q   <= ana_gnt && !ana_we;
      win_read_q   <= win_gnt && !win_we;
      ldr_read_q   <= ldr_gnt && !ldr_we;
    end
  end

  // One grant per cycle, only to a requester
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({ana_gnt, win_gnt, ldr_gnt}))
  else $error("obm_repair_table: more than one grant");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ana_gnt |-> ana_req)
  else $error("obm_repair_table: analyzer granted without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_gnt |-> win_req)
  else $error("obm_repair_table: window granted without a request");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ldr_gnt |-> ldr_req)
  else $error("obm_repair_table: loader granted without a request");

  // Priority order
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_req && win_waited_q |-> win_gnt)
  else $error("obm_repair_table: waiting window read passed over again");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ana_req && !(win_req && win_waited_q) |-> ana_gnt)
  else $error("obm_repair_table: analyzer passed over");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_req && !ana_req |-> win_gnt)
  else $error("obm_repair_table: window read passed over by the loader");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ldr_req && !ana_req && !win_req |-> ldr_gnt)
  else $error("obm_repair_table: loader passed over on an idle port");

  // The window only reads and waits at most one cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_req |-> !win_we)
  else $error("obm_repair_table: window write");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_waited_q |-> win_req && win_gnt)
  else $error("obm_repair_table: window read waited more than one cycle");

  // Read data valid exactly one cycle after a granted read
  assert property (@(posedge clk_i) disable iff (!rst_ni) ana_rvalid == ana_read_q)
  else $error("obm_repair_table: analyzer rvalid out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) win_rvalid == win_read_q)
  else $error("obm_repair_table: window rvalid out of step");
  assert property (@(posedge clk_i) disable iff (!rst_ni) ldr_rvalid == ldr_read_q)
  else $error("obm_repair_table: loader rvalid out of step");

  // Every user shares the RAM output, which is a user's row only in its own rvalid cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0({ana_rvalid, win_rvalid, ldr_rvalid}))
  else $error("obm_repair_table: read data valid for more than one user");

  // Exercise the arbitration
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_req && win_req && win_waited_q);
  cover property (@(posedge clk_i) disable iff (!rst_ni) ana_req && win_req && ldr_req);

endmodule

bind obm_repair_table obm_repair_table_chk u_repair_table_chk (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .ana_req   (ana.req),
    .ana_we    (ana.we),
    .ana_gnt   (ana.gnt),
    .ana_rvalid(ana.rvalid),
    .win_req   (win.req),
    .win_we    (win.we),
    .win_gnt   (win.gnt),
    .win_rvalid(win.rvalid),
    .ldr_req   (ldr.req),
    .ldr_gnt   (ldr.gnt),
    .ldr_we    (ldr.we),
    .ldr_rvalid(ldr.rvalid)
);
