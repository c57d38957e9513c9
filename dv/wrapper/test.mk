# Array wrapper testbench

WRAPPER_FILES := -Idv/common dv/common/obm_tb_pkg.sv rtl/obm_pkg.sv rtl/obm_test_if.sv \
                 rtl/obm_map_if.sv rtl/obm_tile_cfg_if.sv \
                 rtl/obm_wrapper.sv rtl/obm_wrapper_chk.sv rtl/obm_sram_1rw.sv \
                 dv/wrapper/obm_wrapper_bench.sv dv/wrapper/obm_wrapper_tb.sv

$(eval $(call obm_test,wrapper,obm_wrapper_tb,$(WRAPPER_FILES),))
