[tasks]
secded_prove prove
secded_pdr pdr

[options]
# A clocked assertion is checked one step after the values it samples, so a combinational
# check needs a depth of 2
prove: mode prove
prove: depth 2
pdr: mode prove

[engines]
prove: smtbmc bitwuzla
pdr: abc pdr

[script]
read_slang obm_repair_pkg.sv obm_repair_secded_enc.sv obm_repair_secded_dec.sv obm_repair_secded_formal.sv --top obm_repair_secded_formal
prep -top obm_repair_secded_formal

[files]
../rtl/obm_repair_pkg.sv
../rtl/obm_repair_secded_enc.sv
../rtl/obm_repair_secded_dec.sv
obm_repair_secded_formal.sv
