# Wrapper proof harness under random traffic

FORMAL_SIM_FILES := -Idv/common dv/common/obm_tb_pkg.sv rtl/obm_pkg.sv rtl/obm_test_if.sv \
                    rtl/obm_map_if.sv rtl/obm_tile_cfg_if.sv \
                    rtl/obm_wrapper.sv rtl/obm_wrapper_chk.sv rtl/obm_sram_1rw.sv \
                    formal/obm_wrapper_formal.sv dv/formal/obm_wrapper_formal_chk.sv \
                    dv/formal/obm_wrapper_formal_bench.sv dv/formal/obm_wrapper_formal_tb.sv

$(eval $(call obm_test,formal_sim,obm_wrapper_formal_tb,$(FORMAL_SIM_FILES),))
$(eval $(call obm_test,formal_sim_fetch,obm_wrapper_formal_tb,$(FORMAL_SIM_FILES) -GCHECK_FETCH=1,))

# Rebuild when the proof harness changes, it sits outside the folders the test rule watches
$(BUILD)/formal_sim/Vobm_wrapper_formal_tb: formal/obm_wrapper_formal.sv
$(BUILD)/formal_sim_fetch/Vobm_wrapper_formal_tb: formal/obm_wrapper_formal.sv
