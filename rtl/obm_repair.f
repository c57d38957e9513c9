rtl/obm_repair_pkg.sv
rtl/obm_repair_tbl_if.sv
rtl/obm_repair_fuse_if.sv
rtl/obm_repair_chain_if.sv
rtl/obm_repair_ctl_if.sv
rtl/obm_repair_count_prefix.sv
rtl/obm_repair_mask_group.sv
rtl/obm_repair_mask_merge.sv
rtl/obm_repair_sub_ana.sv
rtl/obm_repair_analyzer.sv
rtl/obm_repair_table.sv
rtl/obm_repair_secded_enc.sv
rtl/obm_repair_secded_dec.sv
rtl/obm_fuse_ctrl.sv
rtl/obm_repair_loader_image.sv
rtl/obm_repair_loader.sv
rtl/obm_repair_chain.sv
rtl/obm_repair_segment.sv
rtl/obm_repair_apb.sv
rtl/obm_repair_top.sv
