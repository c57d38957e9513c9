# Repair block end to end: SRAM models with spares, a BIST engine model and the fuse model

E2E_FILES := -Idv/common -Idv/repair -Idv/repair_e2e -f rtl/obm_repair.f dv/common/obm_sram_1rw.sv \
             -f rtl/obm_repair_chk.f dv/common/obm_tb_pkg.sv dv/repair/obm_repair_fuse_model.sv \
             dv/repair_e2e/obm_repair_e2e_pkg.sv dv/repair_e2e/obm_repair_sram_model.sv \
             dv/repair_e2e/obm_repair_engine.sv dv/repair_e2e/obm_repair_e2e_tb.sv
E2E_RUN   := +verilator+seed+11 +seed=11

# Every run takes seconds, so both builds compile at -O0
QUICK_BUILDS += repair_e2e_flow repair_e2e_stream_slot1

# Eight mixed memories, eight slots, the first test builds it
$(eval $(call obm_test,repair_e2e_flow,obm_repair_e2e_tb,$(E2E_FILES) -GBUILD=0,$(E2E_RUN) +test=flow +watchdog=600000))

# $(1) name, $(2) run arguments
define obm_repair_e2e_run
$(call obm_run,$(1),$(BUILD)/repair_e2e_flow/Vobm_repair_e2e_tb,$(2))
endef

$(eval $(call obm_repair_e2e_run,repair_e2e_rdr1,$(E2E_RUN) +test=rdr1 +watchdog=400000))
$(eval $(call obm_repair_e2e_run,repair_e2e_rdr3,$(E2E_RUN) +test=rdr3 +watchdog=200000))
$(eval $(call obm_repair_e2e_run,repair_e2e_stream,$(E2E_RUN) +test=stream +watchdog=200000))
$(eval $(call obm_repair_e2e_run,repair_e2e_rate,$(E2E_RUN) +test=rate +watchdog=100000))
$(eval $(call obm_repair_e2e_run,repair_e2e_abort,$(E2E_RUN) +test=abort +watchdog=300000))
$(eval $(call obm_repair_e2e_run,repair_e2e_cmd,$(E2E_RUN) +test=cmd +watchdog=200000))
$(eval $(call obm_repair_e2e_run,repair_e2e_irq,$(E2E_RUN) +test=irq +watchdog=200000))
$(eval $(call obm_repair_e2e_run,repair_e2e_clear,$(E2E_RUN) +test=clear +watchdog=200000))
$(eval $(call obm_repair_e2e_run,repair_e2e_slots,$(E2E_RUN) +test=slots +watchdog=100000))

# One slot, for slot overflow and a BEGIN that waits for another memory's END
$(eval $(call obm_test,repair_e2e_stream_slot1,obm_repair_e2e_tb,$(E2E_FILES) -GBUILD=1,$(E2E_RUN) +test=stream +watchdog=200000))
$(eval $(call obm_run,repair_e2e_rate_slot1,$(BUILD)/repair_e2e_stream_slot1/Vobm_repair_e2e_tb,$(E2E_RUN) +test=rate +watchdog=100000))
$(eval $(call obm_run,repair_e2e_clear_slot1,$(BUILD)/repair_e2e_stream_slot1/Vobm_repair_e2e_tb,$(E2E_RUN) +test=clear +watchdog=200000))
