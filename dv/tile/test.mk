# Tile testbench, one build per array shape

TILE_TB_FILES := -Idv/common rtl/obm_pkg.sv rtl/obm_misr_pkg.sv rtl/obm_cmd_if.sv \
                 rtl/obm_evt_if.sv rtl/obm_test_if.sv rtl/obm_map_if.sv rtl/obm_sig_if.sv \
                 rtl/obm_tile_cfg_if.sv rtl/obm_leaf_if.sv rtl/obm_wrapper.sv \
                 rtl/obm_wrapper_chk.sv rtl/obm_signature.sv rtl/obm_signature_chk.sv \
                 rtl/obm_march_seq.sv rtl/obm_march_seq_chk.sv rtl/obm_leaf.sv rtl/obm_tile.sv \
                 rtl/obm_tile_chk.sv dv/common/obm_tb_pkg.sv dv/common/obm_sram_1rw.sv \
                 dv/tile/tb_tile.sv

$(eval $(call obm_test,tile_d100_w13,tb_tile,$(TILE_TB_FILES) -GDEPTH=100 -GWIDTH=13,+seed=1))
$(eval $(call obm_test,tile_d64_w8,tb_tile,$(TILE_TB_FILES) -GDEPTH=64 -GWIDTH=8,+seed=2))
$(eval $(call obm_test,tile_d4096_w144,tb_tile,$(TILE_TB_FILES) -GDEPTH=4096 -GWIDTH=144 -GDIRECTED=0,+seed=3))
$(eval $(call obm_test,tile_noext,tb_tile,$(TILE_TB_FILES) -GDEPTH=64 -GWIDTH=8 -GEXTENDED_EN=0 -GFORCED_SLOT_EN=0 -GDIRECTED=0,+seed=4))
