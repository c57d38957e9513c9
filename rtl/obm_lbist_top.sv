// Logic BIST block top level

module obm_lbist_top
  import obm_lbist_pkg::*;
#(
    parameter int unsigned                   NUM_CHAINS   = 64,
    parameter int unsigned                   MAX_SHIFT    = 1024,
    parameter int unsigned                   RING_W       = 64,
    parameter int unsigned                   MISR_W       = 64,
    parameter int unsigned                   NUM_INPUTS   = 8,
    parameter int unsigned                   NUM_SIGS     = 8,
    parameter bit                            DET_EN       = 1'b1,
    parameter obl_cfg_t                      DEFAULT_CFG  = OBL_DEFAULT_CFG,
    parameter logic        [ OBL_MAX_W-1:0]  DEFAULT_SEED = OBL_DEFAULT_SEED,
    parameter obl_sig_table_t                DEFAULT_SIGS = OBL_DEFAULT_SIGS,
    parameter logic        [OBL_MAX_CHAINS-1:0] DEFAULT_MASK = OBL_DEFAULT_MASK
) (
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      psel_i,
    input  logic                      penable_i,
    input  logic                      pwrite_i,
    input  logic [OBL_APB_ADDR_W-1:0] paddr_i,
    input  logic [    OBL_WORD_W-1:0] pwdata_i,
    input  logic [               3:0] pstrb_i,
    input  logic [               2:0] pprot_i,
    output logic [    OBL_WORD_W-1:0] prdata_o,
    output logic                      pready_o,
    output logic                      pslverr_o,
    output logic                      irq_o,
    input  logic                      start_i,
    input  logic                      abort_i,
    output logic                      done_o,
    output logic                      pass_o,
    output logic                      cut_req_o,
    input  logic                      cut_ack_i,
    output logic                      test_mode_o,
    output logic                      cut_rst_no,
    output logic                      cut_clk_en_o,
    output logic                      scan_en_o,
    output logic [    NUM_CHAINS-1:0] chain_si_o,
    input  logic [    NUM_CHAINS-1:0] chain_so_i,
    input  logic                      pd_valid_i,
    output logic                      pd_ready_o,
    input  logic [    OBL_WORD_W-1:0] pd_data_i
);

  // Unit connections
  obm_lbist_cfg_if #(
      .NUM_CHAINS(NUM_CHAINS),
      .RING_W    (RING_W),
      .MISR_W    (MISR_W),
      .NUM_SIGS  (NUM_SIGS)
  ) cfg ();
  obm_lbist_ctl_if #(.MISR_W(MISR_W)) ctl ();
  obm_lbist_seq_if seq ();
  obm_lbist_step_if step ();
  obm_lbist_chan_if #(.NUM_INPUTS(NUM_INPUTS)) chan ();
  obm_lbist_mask_if #(.NUM_CHAINS(NUM_CHAINS)) mask ();
  obm_lbist_sig_if #(.MISR_W(MISR_W)) sig ();
  obm_lbist_stream_if stream ();

  // Register file
  obm_lbist_apb #(
      .NUM_CHAINS  (NUM_CHAINS),
      .MAX_SHIFT   (MAX_SHIFT),
      .RING_W      (RING_W),
      .MISR_W      (MISR_W),
      .NUM_INPUTS  (NUM_INPUTS),
      .NUM_SIGS    (NUM_SIGS),
      .DET_EN      (DET_EN),
      .DEFAULT_CFG (DEFAULT_CFG),
      .DEFAULT_SEED(DEFAULT_SEED),
      .DEFAULT_SIGS(DEFAULT_SIGS),
      .DEFAULT_MASK(DEFAULT_MASK)
  ) u_apb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .psel_i   (psel_i),
      .penable_i(penable_i),
      .pwrite_i (pwrite_i),
      .paddr_i  (paddr_i),
      .pwdata_i (pwdata_i),
      .pstrb_i  (pstrb_i),
      .pprot_i  (pprot_i),
      .prdata_o (prdata_o),
      .pready_o (pready_o),
      .pslverr_o(pslverr_o),
      .irq_o    (irq_o),
      .cfg      (cfg),
      .ctl      (ctl)
  );

  // Session control
  obm_lbist_session #(
      .MAX_SHIFT(MAX_SHIFT),
      .RING_W   (RING_W),
      .MISR_W   (MISR_W),
      .NUM_SIGS (NUM_SIGS),
      .DET_EN   (DET_EN)
  ) u_session (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .cfg      (cfg),
      .ctl      (ctl),
      .seq      (seq),
      .sig      (sig),
      .stream   (stream),
      .start_i  (start_i),
      .abort_i  (abort_i),
      .cut_ack_i(cut_ack_i),
      .cut_req_o(cut_req_o),
      .done_o   (done_o),
      .pass_o   (pass_o)
  );

  // Core-side sequence
  obm_lbist_seq #(
      .MAX_SHIFT(MAX_SHIFT),
      .DET_EN   (DET_EN)
  ) u_seq (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .cfg         (cfg),
      .ctl         (seq),
      .step        (step),
      .chan        (chan),
      .test_mode_o (test_mode_o),
      .cut_rst_no  (cut_rst_no),
      .cut_clk_en_o(cut_clk_en_o),
      .scan_en_o   (scan_en_o)
  );

  // Pattern stream
  if (DET_EN) begin : g_stream
    obm_lbist_stream #(
        .NUM_CHAINS(NUM_CHAINS),
        .MAX_SHIFT (MAX_SHIFT),
        .NUM_INPUTS(NUM_INPUTS)
    ) u_stream (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .cfg       (cfg),
        .stream    (stream),
        .step      (step),
        .chan      (chan),
        .mask      (mask),
        .pd_valid_i(pd_valid_i),
        .pd_ready_o(pd_ready_o),
        .pd_data_i (pd_data_i)
    );
  end else begin : g_no_stream
    assign chan.valid          = 1'b0;
    assign chan.bits           = '0;
    assign mask.valid          = 1'b0;
    assign mask.mask           = '0;
    assign stream.header_error = 1'b0;
    assign stream.starved      = 1'b0;
    assign pd_ready_o          = 1'b0;

    // Mark the stream inputs unused
    logic unused_stream;
    assign unused_stream = pd_valid_i ^ (^pd_data_i);
  end

  // Decompressor
  obm_lbist_decomp #(
      .NUM_CHAINS(NUM_CHAINS),
      .RING_W    (RING_W),
      .NUM_INPUTS(NUM_INPUTS)
  ) u_decomp (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg       (cfg),
      .step      (step),
      .chan      (chan),
      .chain_si_o(chain_si_o)
  );

  // Compactor
  obm_lbist_compact #(
      .NUM_CHAINS(NUM_CHAINS),
      .MISR_W    (MISR_W)
  ) u_compact (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .cfg       (cfg),
      .step      (step),
      .mask      (mask),
      .sig       (sig),
      .chain_so_i(chain_so_i)
  );

endmodule
