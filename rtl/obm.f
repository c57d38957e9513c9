rtl/obm_pkg.sv
rtl/obm_misr_pkg.sv
rtl/obm_cmd_if.sv
rtl/obm_evt_if.sv
rtl/obm_test_if.sv
rtl/obm_map_if.sv
rtl/obm_sig_if.sv
rtl/obm_tile_cfg_if.sv
rtl/obm_leaf_if.sv
rtl/obm_sched_if.sv
rtl/obm_res_if.sv
rtl/obm_signature.sv
rtl/obm_net_node.sv
rtl/obm_net.sv
rtl/obm_wrapper.sv
rtl/obm_fail_log.sv
rtl/obm_results.sv
rtl/obm_apb_regs.sv
rtl/obm_sched_first.sv
rtl/obm_sched_min.sv
rtl/obm_sched_select.sv
rtl/obm_scheduler.sv
rtl/obm_march_seq.sv
rtl/obm_leaf.sv
rtl/obm_tile.sv
rtl/obm_ctrl.sv
rtl/obm_top.sv
