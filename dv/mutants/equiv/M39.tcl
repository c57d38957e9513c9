# M39 against the original fuse controller

# The mutant changes the commit bits of target_q, which every read masks off. The proof
# needs flat ports, so write a wrapper around the unit first.
set wrapper [open M39_flat.sv w]
puts $wrapper {
module obm_fuse_ctrl_flat
  import obm_repair_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      req_i,
    input  obr_fuse_op_e              op_i,
    input  logic [               7:0] word_i,
    input  obr_record_t               record_i,
    input  obr_fuse_timing_t          timing_i,
    input  logic                      pgm_allow_i,
    input  logic [    OBR_FUSE_W-1:0] fuse_rdata_i,
    output logic                      done_o,
    output obr_fuse_result_e          result_o,
    output obr_record_t               data_o,
    output logic                      corrected_o,
    output obr_fuse_word_t            raw_o,
    output logic [               7:0] fuse_addr_o,
    output logic                      fuse_read_o,
    output logic                      fuse_pgm_o,
    output logic [OBR_FUSE_BIT_W-1:0] fuse_bit_o,
    output logic                      fuse_supply_o
);
  obm_repair_fuse_if #(.AW(8)) op ();
  obm_repair_ctl_if ctl ();
  assign op.req      = req_i;
  assign op.op       = op_i;
  assign op.word     = word_i;
  assign op.record   = record_i;
  assign ctl.timing  = timing_i;
  assign done_o      = op.done;
  assign result_o    = op.result;
  assign data_o      = op.data;
  assign corrected_o = op.corrected;
  assign raw_o       = op.raw;
  obm_fuse_ctrl #(
      .FUSE_WORDS(256)
  ) u_fuse_ctrl (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op           (op),
      .ctl          (ctl),
      .pgm_allow_i  (pgm_allow_i),
      .fuse_addr_o  (fuse_addr_o),
      .fuse_read_o  (fuse_read_o),
      .fuse_rdata_i (fuse_rdata_i),
      .fuse_pgm_o   (fuse_pgm_o),
      .fuse_bit_o   (fuse_bit_o),
      .fuse_supply_o(fuse_supply_o)
  );
endmodule
}
close $wrapper

set common {rtl/obm_repair_pkg.sv rtl/obm_repair_fuse_if.sv rtl/obm_repair_ctl_if.sv
            rtl/obm_repair_secded_enc.sv rtl/obm_repair_secded_dec.sv}

# Elaborate one copy, split its registers into bits and drop the bits nothing reads
proc elaborate {unit name} {
  global common
  yosys read_slang {*}$common $unit M39_flat.sv --top obm_fuse_ctrl_flat
  yosys prep -top obm_fuse_ctrl_flat
  yosys flatten
  yosys memory_map
  yosys splitcells
  yosys opt_clean -purge
  yosys setundef -undriven -zero
}

elaborate rtl/obm_fuse_ctrl.sv gold
yosys rename obm_fuse_ctrl_flat gold
yosys design -stash gold

# Let every undefined bit of the mutant take any value in every cycle
elaborate mutant/obm_fuse_ctrl.sv gate
yosys setundef -anyseq
yosys rename obm_fuse_ctrl_flat gate
yosys design -stash gate

# Match every net of the same name, registers included, and prove each match from its cone
yosys design -copy-from gold -as gold gold
yosys design -copy-from gate -as gate gate
yosys equiv_make gold gate equiv
yosys hierarchy -top equiv
yosys select -assert-min 1 t:\$equiv
yosys equiv_simple
yosys equiv_status -assert
