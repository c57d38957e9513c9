[tasks]
prove_forced prove d8f1
prove_unforced prove d8f0
prove_odd prove d6f1
prove_refusal prove fetch
pdr_forced pdr d8f1
cover_forced cover d8f1

[options]
prove: mode prove
prove: depth 8
pdr: mode prove
cover: mode cover
cover: depth 56

[engines]
prove: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
d8f1: read_slang obm_pkg.sv obm_test_if.sv obm_map_if.sv obm_tile_cfg_if.sv obm_wrapper.sv obm_sram_1rw.sv obm_wrapper_formal.sv --top obm_wrapper_formal -G DEPTH=8 -G WIDTH=4 -G FORCED_SLOT_EN=1 -G CHECK_FETCH=0
d8f0: read_slang obm_pkg.sv obm_test_if.sv obm_map_if.sv obm_tile_cfg_if.sv obm_wrapper.sv obm_sram_1rw.sv obm_wrapper_formal.sv --top obm_wrapper_formal -G DEPTH=8 -G WIDTH=4 -G FORCED_SLOT_EN=0 -G CHECK_FETCH=0
d6f1: read_slang obm_pkg.sv obm_test_if.sv obm_map_if.sv obm_tile_cfg_if.sv obm_wrapper.sv obm_sram_1rw.sv obm_wrapper_formal.sv --top obm_wrapper_formal -G DEPTH=6 -G WIDTH=4 -G FORCED_SLOT_EN=1 -G CHECK_FETCH=0
fetch: read_slang obm_pkg.sv obm_test_if.sv obm_map_if.sv obm_tile_cfg_if.sv obm_wrapper.sv obm_sram_1rw.sv obm_wrapper_formal.sv --top obm_wrapper_formal -G DEPTH=8 -G WIDTH=4 -G FORCED_SLOT_EN=1 -G CHECK_FETCH=1
prep -top obm_wrapper_formal

[files]
../rtl/obm_pkg.sv
../rtl/obm_test_if.sv
../rtl/obm_map_if.sv
../rtl/obm_tile_cfg_if.sv
../rtl/obm_wrapper.sv
../rtl/obm_sram_1rw.sv
obm_wrapper_formal.sv
