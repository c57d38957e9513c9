# Test network tests

NET_FILES := -Idv/common rtl/obm_pkg.sv rtl/obm_cmd_if.sv rtl/obm_evt_if.sv rtl/obm_net_node.sv rtl/obm_net.sv \
             rtl/obm_net_node_chk.sv rtl/obm_net_chk.sv dv/common/obm_tb_pkg.sv dv/net/obm_net_tb.sv

$(eval $(call obm_test,net_n1,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=1,+verilator+seed+11))
$(eval $(call obm_test,net_n5,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=5,+verilator+seed+12))
$(eval $(call obm_test,net_n16,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=16,+verilator+seed+13))
$(eval $(call obm_test,net_n128,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=128,+verilator+seed+14))
$(eval $(call obm_test,net_n5_r2,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=5 -GRADIX=2,+verilator+seed+15))
$(eval $(call obm_test,net_n128_r2,obm_net_tb,$(NET_FILES) -GNUM_ARRAYS=128 -GRADIX=2,+verilator+seed+16))
