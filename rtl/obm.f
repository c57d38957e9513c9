rtl/obm_pkg.sv
rtl/obm_cmd_if.sv
rtl/obm_evt_if.sv
rtl/obm_test_if.sv
rtl/obm_map_if.sv
rtl/obm_sig_if.sv
rtl/obm_tile_cfg_if.sv
rtl/obm_leaf_if.sv
rtl/obm_sched_if.sv
rtl/obm_res_if.sv
