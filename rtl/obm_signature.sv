// Signature unit

module obm_signature
  import obm_pkg::*;
#(
    parameter int unsigned WIDTH = 8,
    parameter bit EXTENDED_EN = 1'b1
) (
    input logic clk_i,
    input logic rst_ni,
    obm_test_if.mon test,
    obm_sig_if.sig sig
);

  localparam logic [OBM_MAX_WIDTH-1:0] PolyFull = obm_misr_pkg::obm_misr_poly(WIDTH);
  localparam logic [OBM_MAX_WIDTH-1:0] SeedFull = obm_misr_pkg::OBM_MISR_SEED;
  localparam logic [WIDTH-1:0] Poly = PolyFull[WIDTH-1:0];
  localparam logic [WIDTH-1:0] Seed = SeedFull[WIDTH-1:0];
  localparam int unsigned CmpW = $clog2(OBM_NUM_CMP);

  // Decode the signature role
  logic                 stopped_q;
  logic                 accept;
  logic                 close;
  logic                 invert;
  logic     [WIDTH-1:0] word;
  logic     [WIDTH-1:0] misr_q;
  logic     [WIDTH-1:0] misr_next;
  logic     [WIDTH-1:0] ref_q;
  logic                 load_ref;
  logic                 compare;
  obm_cmp_e             compare_point;

  assign accept = test.rd_valid && test.rd_tag.compress && !stopped_q && !sig.start && !sig.stop;
  assign close  = accept && test.rd_tag.last;

  always_comb begin
    invert        = 1'b0;
    load_ref      = 1'b0;
    compare       = 1'b0;
    compare_point = CMP_S1B_S1;
    unique case (test.rd_tag.sig)
      SIG_S1: begin
        load_ref = 1'b1;
      end
      SIG_S1B: begin
        compare       = EXTENDED_EN;
        compare_point = CMP_S1B_S1;
      end
      SIG_S2: begin
        invert        = 1'b1;
        load_ref      = 1'b1;
        compare       = 1'b1;
        compare_point = CMP_S2_S1;
      end
      SIG_S2B: begin
        invert        = 1'b1;
        compare       = EXTENDED_EN;
        compare_point = CMP_S2B_S2;
      end
      SIG_S3: begin
        load_ref      = 1'b1;
        compare       = 1'b1;
        compare_point = CMP_S3_S2;
      end
      SIG_S4: begin
        load_ref = 1'b1;
      end
      SIG_S4B: begin
        compare       = EXTENDED_EN;
        compare_point = CMP_S4B_S4;
      end
      SIG_S5: begin
        invert        = 1'b1;
        load_ref      = 1'b1;
        compare       = 1'b1;
        compare_point = CMP_S5_S4;
      end
      SIG_S5B: begin
        invert        = 1'b1;
        compare       = EXTENDED_EN;
        compare_point = CMP_S5B_S5;
      end
      SIG_S6: begin
        load_ref      = 1'b1;
        compare       = 1'b1;
        compare_point = CMP_S6_S5;
      end
      default: ;
    endcase
  end

  // Step the MISR
  assign word      = test.rd_data ^ {WIDTH{invert}};
  assign misr_next = {misr_q[WIDTH-2:0], 1'b0} ^ (misr_q[WIDTH-1] ? Poly : '0) ^ word;

  // Track start and stop
  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      stopped_q <= 1'b1;
    end else if (sig.start) begin
      stopped_q <= 1'b0;
    end else if (sig.stop) begin
      stopped_q <= 1'b1;
    end
  end

  // Seed, close and load the reference
  always_ff @(posedge clk_i) begin
    if (!rst_ni || sig.start) begin
      misr_q <= Seed;
      ref_q  <= '0;
    end else if (accept) begin
      misr_q <= close ? Seed : misr_next;
      if (close && load_ref) begin
        ref_q <= misr_next;
      end
    end
  end

  // Register the difference ahead of its OR tree
  logic             compare_valid_q;
  logic [ CmpW-1:0] compare_point_q;
  logic [WIDTH-1:0] difference_q;
  logic             mismatch;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || sig.start || sig.stop) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= close && compare;
    end
  end

  always_ff @(posedge clk_i) begin
    if (close && compare) begin
      compare_point_q <= compare_point;
      difference_q    <= misr_next ^ ref_q;
    end
  end

  assign mismatch = compare_valid_q && |difference_q && !sig.start && !sig.stop;

  // Capture failing compares
  obm_fail_mask_t fail_mask_q;
  obm_cmp_e       first_pair_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni || sig.start) begin
      fail_mask_q  <= '0;
      first_pair_q <= CMP_S1B_S1;
    end else if (mismatch) begin
      fail_mask_q[compare_point_q] <= 1'b1;
      if (fail_mask_q == '0 || compare_point_q < first_pair_q) begin
        first_pair_q <= obm_cmp_e'(compare_point_q);
      end
    end
  end

  assign sig.busy       = compare_valid_q || (close && compare);
  assign sig.fail_mask  = fail_mask_q;
  assign sig.first_pair = first_pair_q;

endmodule
