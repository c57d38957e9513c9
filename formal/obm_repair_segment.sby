[tasks]
segment_d64 prove d64
segment_d64_pdr pdr d64
segment_rows prove rows
segment_ios prove ios
segment_none prove none
segment_wide prove wide
segment_cover cover d64

[options]
prove: mode prove
prove: depth 4
pdr: mode prove
cover: mode cover
cover: depth 32

[engines]
prove: smtbmc yices
pdr: abc pdr
cover: smtbmc yices

[script]
d64: read_slang obm_repair_pkg.sv obm_repair_segment.sv obm_repair_segment_formal.sv --top obm_repair_segment_formal -G DEPTH=64 -G WIDTH=8 -G ROW_MUX=1 -G SPARE_ROWS=2 -G SPARE_IOS=2
rows: read_slang obm_repair_pkg.sv obm_repair_segment.sv obm_repair_segment_formal.sv --top obm_repair_segment_formal -G DEPTH=1024 -G WIDTH=32 -G ROW_MUX=4 -G SPARE_ROWS=2 -G SPARE_IOS=0
ios: read_slang obm_repair_pkg.sv obm_repair_segment.sv obm_repair_segment_formal.sv --top obm_repair_segment_formal -G DEPTH=64 -G WIDTH=13 -G ROW_MUX=8 -G SPARE_ROWS=0 -G SPARE_IOS=1
none: read_slang obm_repair_pkg.sv obm_repair_segment.sv obm_repair_segment_formal.sv --top obm_repair_segment_formal -G DEPTH=100 -G WIDTH=8 -G ROW_MUX=2 -G SPARE_ROWS=0 -G SPARE_IOS=0
wide: read_slang obm_repair_pkg.sv obm_repair_segment.sv obm_repair_segment_formal.sv --top obm_repair_segment_formal -G DEPTH=16384 -G WIDTH=144 -G ROW_MUX=1 -G SPARE_ROWS=2 -G SPARE_IOS=2
prep -top obm_repair_segment_formal

[files]
../rtl/obm_repair_pkg.sv
../rtl/obm_repair_segment.sv
obm_repair_segment_formal.sv
