rtl/obm_sram_1rw.sv
