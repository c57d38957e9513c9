# Repair analyzer against its reference model and an exhaustive repair search

REPAIR_ANA_FILES := -Idv/common -Idv/repair_ana -f rtl/obm_repair.f dv/common/obm_sram_1rw.sv \
                    -f rtl/obm_repair_chk.f rtl/obm_repair_lint.vlt dv/common/obm_tb_pkg.sv \
                    dv/repair_ana/obm_repair_ana_pkg.sv dv/repair_ana/obm_repair_ana_tb.sv

# The model against the search, no RTL
$(eval $(call obm_test,repair_ana_model,obm_repair_ana_model_tb,-Idv/common -Idv/repair_ana \
  rtl/obm_repair_pkg.sv dv/common/obm_tb_pkg.sv dv/repair_ana/obm_repair_ana_pkg.sv \
  dv/repair_ana/obm_repair_ana_model_tb.sv,+seed=11 +maps=10000))

# 128 memories of drawn geometry and eight slots
$(eval $(call obm_test,repair_ana_exact,obm_repair_ana_tb,$(REPAIR_ANA_FILES),\
  +seed=5 +test=exact +maps=20000 +watchdog=4000000))
$(eval $(call obm_run,repair_ana_stream,$(BUILD)/repair_ana_exact/Vobm_repair_ana_tb,\
  +seed=7 +test=stream +watchdog=400000))

# Ten memories and one slot, compiled at -O0 for its short runs
QUICK_BUILDS += repair_ana_stream1
$(eval $(call obm_test,repair_ana_stream1,obm_repair_ana_tb,$(REPAIR_ANA_FILES) -GNUM_MEMS=10 \
  -GNUM_SLOTS=1,+seed=9 +test=stream +watchdog=400000))
$(eval $(call obm_run,repair_ana_exact1,$(BUILD)/repair_ana_stream1/Vobm_repair_ana_tb,\
  +seed=13 +test=exact +maps=3000 +watchdog=2000000))
