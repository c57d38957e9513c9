// Scheduler domain selection

module obm_sched_select
  import obm_pkg::*;
#(
    parameter int unsigned COUNT_W = 8,
    parameter logic [OBM_NUM_DOMAINS-1:0] USED = '1
) (
    input logic clk_i,
    input logic rst_ni,

    // Domain state from the scheduler
    input logic [OBM_NUM_DOMAINS-1:0][OBM_WEIGHT_W-1:0] weight_i,
    input logic [OBM_NUM_DOMAINS-1:0][     COUNT_W-1:0] dom_count_i,
    input logic [OBM_NUM_DOMAINS-1:0]                   eligible_i,
    input logic [      OBM_AGE_W-1:0]                   age_limit_i,

    // START issued for a domain
    input logic                    start_i,
    input logic [OBM_DOMAIN_W-1:0] start_domain_i,

    // Winner of the minimum pipeline
    output logic                    win_valid_o,
    output logic [OBM_DOMAIN_W-1:0] win_domain_o,

    // Pass state, for the checker and the testbench
    output logic [OBM_NUM_DOMAINS-1:0][OBM_PASS_W-1:0] pass_o,
    output logic [     OBM_PASS_W-1:0]                 reference_o
);

  localparam int unsigned ND = OBM_NUM_DOMAINS;
  localparam int unsigned PASS_W = OBM_PASS_W;
  localparam int unsigned CHARGE_W = OBM_STRIDE_W + COUNT_W;
  localparam int unsigned CLAMP_BIT = 40;
  localparam int unsigned OFFSET_BIT = 46;
  localparam int unsigned ELIG_KEY_W = 2 + PASS_W + 2 * OBM_DOMAIN_W;
  localparam int unsigned ACTIVE_KEY_W = 1 + PASS_W;

  logic [          ND-1:0][OBM_STRIDE_W-1:0] stride_q;
  logic [          ND-1:0][    CHARGE_W-1:0] charge_q;
  logic [          ND-1:0][      PASS_W-1:0] pass_q;
  logic [          ND-1:0][      PASS_W-1:0] pass_next;
  logic [      PASS_W-1:0]                   reference_q;
  logic [      PASS_W-1:0]                   bound;
  logic                                      offset_fire;
  logic [             2:0]                   fresh_q;

  logic [          ND-1:0]                   eligible_q;
  logic [          ND-1:0]                   rejoin;
  logic [          ND-1:0]                   raise;
  logic [          ND-1:0]                   raise_wait_q;
  logic [          ND-1:0]                   ranked;
  logic [          ND-1:0]                   active;

  logic [          ND-1:0][   OBM_AGE_W-1:0] age_q;
  logic [          ND-1:0]                   aged;
  logic [OBM_DOMAIN_W-1:0]                   last_domain_q;

  logic [          ND-1:0][  ELIG_KEY_W-1:0] elig_key;
  logic [          ND-1:0][ACTIVE_KEY_W-1:0] active_key;
  logic [  ELIG_KEY_W-1:0]                   elig_min;
  logic [ACTIVE_KEY_W-1:0]                   active_min;

  // Recompute the charge as stride times in-flight count in its own stage. An
  // incremental charge would drift when a weight changes with arrays in flight.
  // A domain without arrays keeps a zero charge and pass, so its logic is left out.
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stride_q <= '0;
      charge_q <= '0;
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (USED[d]) begin
          stride_q[d] <= obm_stride(weight_i[d]);
          charge_q[d] <= CHARGE_W'(stride_q[d]) * CHARGE_W'(dom_count_i[d]);
        end
      end
    end
  end

  // Raise a domain that joins with nothing in flight to the reference
  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      rejoin[d] = eligible_i[d] && !eligible_q[d] && (dom_count_i[d] == '0);
      raise[d]  = (rejoin[d] || raise_wait_q[d]) && !offset_fire;
    end
  end

  // The reference is the lowest pass among domains that are eligible or hold arrays
  // in flight. Clamp and offset follow it, so no pass can run away while every
  // active domain waits on runs in flight.
  assign offset_fire = reference_q[PASS_W-1];
  assign bound = reference_q + (PASS_W'(1) << CLAMP_BIT);

  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      if (!USED[d]) begin
        pass_next[d] = '0;
      end else if (offset_fire) begin
        if (pass_q[d][PASS_W-1:OFFSET_BIT] == '0) begin
          pass_next[d] = '0;
        end else begin
          pass_next[d] = pass_q[d] - (PASS_W'(1) << OFFSET_BIT);
        end
      end else if (raise[d] && (pass_q[d] < reference_q)) begin
        pass_next[d] = reference_q;
      end else if (pass_q[d] > bound) begin
        pass_next[d] = bound;
      end else begin
        pass_next[d] = pass_q[d] + PASS_W'(charge_q[d]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pass_q       <= '0;
      eligible_q   <= '0;
      raise_wait_q <= '0;
    end else begin
      pass_q       <= pass_next;
      eligible_q   <= eligible_i;
      raise_wait_q <= (rejoin | raise_wait_q) & {ND{offset_fire}};
    end
  end

  // Ignore the minimum pipeline for three cycles after an offset, because it still
  // holds passes from before the offset
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      fresh_q     <= '0;
      reference_q <= '0;
    end else begin
      fresh_q <= {fresh_q[1:0], 1'b1} & {3{!offset_fire}};
      if (offset_fire) begin
        reference_q <= reference_q - (PASS_W'(1) << OFFSET_BIT);
      end else if (fresh_q[2] && !active_min[ACTIVE_KEY_W-1]) begin
        reference_q <= active_min[PASS_W-1:0];
      end
    end
  end

  // Count decisions that passed over each eligible domain
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      age_q         <= '0;
      last_domain_q <= OBM_DOMAIN_W'(ND - 1);
    end else begin
      for (int unsigned d = 0; d < ND; d++) begin
        if (!eligible_q[d]) begin
          age_q[d] <= '0;
        end else if (start_i) begin
          if (start_domain_i == OBM_DOMAIN_W'(d)) begin
            age_q[d] <= '0;
          end else if (age_q[d] != '1) begin
            age_q[d] <= age_q[d] + 1'b1;
          end
        end
      end
      if (start_i) begin
        last_domain_q <= start_domain_i;
      end
    end
  end

  // Build the keys: valid, aged, pass, tie rank, domain
  always_comb begin
    for (int unsigned d = 0; d < ND; d++) begin
      logic [OBM_DOMAIN_W-1:0] rank;
      rank = OBM_DOMAIN_W'(d) - last_domain_q - 1'b1;
      ranked[d] = eligible_q[d] && !raise_wait_q[d];
      active[d] = (eligible_q[d] || (dom_count_i[d] != '0)) && !raise_wait_q[d];
      aged[d] = (age_limit_i != '0) && (age_q[d] >= age_limit_i);
      // Aged domains ignore the pass and go round-robin, so each waits at most ND picks
      elig_key[d] = {
        !ranked[d], !aged[d], aged[d] ? PASS_W'(0) : pass_q[d], rank, OBM_DOMAIN_W'(d)
      };
      active_key[d] = {!active[d], pass_q[d]};
    end
  end

  obm_sched_min #(
      .KEY_W(ELIG_KEY_W)
  ) u_elig_min (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .key_i    (elig_key),
      .min_key_o(elig_min)
  );

  obm_sched_min #(
      .KEY_W(ACTIVE_KEY_W)
  ) u_active_min (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .key_i    (active_key),
      .min_key_o(active_min)
  );

  assign win_valid_o  = fresh_q[2] && !elig_min[ELIG_KEY_W-1];
  assign win_domain_o = elig_min[OBM_DOMAIN_W-1:0];
  assign pass_o       = pass_q;
  assign reference_o  = reference_q;

endmodule
