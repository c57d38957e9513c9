syn/asap7/obm_sram_1rw.sv
syn/asap7/obm_fakeram7_model.sv
syn/asap7/fakeram7_64x21.sv
syn/asap7/fakeram7_64x25.sv
syn/asap7/fakeram7_64x28.sv
syn/asap7/fakeram7_128x64.sv
syn/asap7/fakeram7_256x32.sv
syn/asap7/fakeram7_256x34.sv
syn/asap7/fakeram7_2048x39.sv
