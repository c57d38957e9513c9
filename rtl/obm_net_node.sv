// Test network node

module obm_net_node
  import obm_pkg::*;
#(
    parameter int unsigned CHILDREN = 4
) (
    input logic clk_i,
    input logic rst_ni,

    // Commands down
    input  logic     cmd_valid_i,
    input  obm_cmd_t cmd_i,
    output logic     cmd_valid_o,
    output obm_cmd_t cmd_o,

    // Events from the children
    input  logic     [CHILDREN-1:0] child_valid_i,
    input  obm_evt_t [CHILDREN-1:0] child_evt_i,
    output logic     [CHILDREN-1:0] child_ready_o,

    // Events to the parent
    output logic     parent_valid_o,
    output obm_evt_t parent_evt_o,
    input  logic     parent_ready_i
);

  localparam int unsigned CHILD_W = (CHILDREN > 1) ? $clog2(CHILDREN) : 1;

  logic                    cmd_valid_q;
  obm_cmd_t                cmd_q;

  logic     [CHILDREN-1:0] ready_q;
  logic     [CHILDREN-1:0] slot_valid_q;
  obm_evt_t [CHILDREN-1:0] slot_evt_q;
  logic     [CHILDREN-1:0] push;
  logic     [CHILDREN-1:0] head_valid;
  obm_evt_t [CHILDREN-1:0] head_evt;
  logic     [CHILDREN-1:0] take;

  logic     [ CHILD_W-1:0] last_q;
  logic     [ CHILD_W-1:0] grant_index;
  logic                    grant_found;
  logic                    load;

  logic                    out_valid_q;
  obm_evt_t                out_evt_q;

  // Register the command
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
    end else begin
      cmd_valid_q <= cmd_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    cmd_q <= cmd_i;
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o       = cmd_q;

  // Offer the held event first, else the one arriving
  always_comb begin
    for (int unsigned c = 0; c < CHILDREN; c++) begin
      push[c]       = child_valid_i[c] & ready_q[c];
      head_valid[c] = slot_valid_q[c] | push[c];
      head_evt[c]   = slot_valid_q[c] ? slot_evt_q[c] : child_evt_i[c];
    end
  end

  // Pick the next child after the last one served
  always_comb begin
    logic [CHILD_W:0] candidate;
    grant_index = '0;
    grant_found = 1'b0;
    for (int unsigned step = 1; step <= CHILDREN; step++) begin
      candidate = {1'b0, last_q} + (CHILD_W + 1)'(step);
      if (candidate >= (CHILD_W + 1)'(CHILDREN)) begin
        candidate = candidate - (CHILD_W + 1)'(CHILDREN);
      end
      if (!grant_found && head_valid[candidate[CHILD_W-1:0]]) begin
        grant_found = 1'b1;
        grant_index = candidate[CHILD_W-1:0];
      end
    end
  end

  assign load = !out_valid_q || parent_ready_i;

  always_comb begin
    for (int unsigned c = 0; c < CHILDREN; c++) begin
      take[c] = load && grant_found && (grant_index == CHILD_W'(c));
    end
  end

  // Hold an event that was not taken, ready only while the slot stays free
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      ready_q      <= '0;
    end else begin
      for (int unsigned c = 0; c < CHILDREN; c++) begin
        slot_valid_q[c] <= head_valid[c] && !take[c];
        ready_q[c]      <= !(head_valid[c] && !take[c]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CHILDREN; c++) begin
      if (!slot_valid_q[c]) begin
        slot_evt_q[c] <= child_evt_i[c];
      end
    end
  end

  assign child_ready_o = ready_q;

  // Output register toward the parent
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
      last_q      <= CHILD_W'(CHILDREN - 1);
    end else if (load) begin
      out_valid_q <= grant_found;
      if (grant_found) begin
        last_q <= grant_index;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (load && grant_found) begin
      out_evt_q <= head_evt[grant_index];
    end
  end

  assign parent_valid_o = out_valid_q;
  assign parent_evt_o   = out_evt_q;

endmodule
