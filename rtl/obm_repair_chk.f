rtl/obm_repair_analyzer_chk.sv
rtl/obm_repair_table_chk.sv
rtl/obm_fuse_ctrl_chk.sv
rtl/obm_repair_loader_chk.sv
rtl/obm_repair_chain_chk.sv
rtl/obm_repair_segment_chk.sv
rtl/obm_repair_apb_chk.sv
