rtl/obm_signature_chk.sv
rtl/obm_net_node_chk.sv
rtl/obm_net_chk.sv
rtl/obm_wrapper_chk.sv
rtl/obm_fail_log_chk.sv
rtl/obm_results_chk.sv
rtl/obm_apb_chk.sv
rtl/obm_scheduler_chk.sv
rtl/obm_march_seq_chk.sv
rtl/obm_tile_chk.sv
rtl/obm_ctrl_chk.sv
