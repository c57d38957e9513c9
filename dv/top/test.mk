# Top-level tests: mission path, runs, resets, review cases, fault detection and domains without arrays

TOP_TB_FILES := -Idv/common -Idv/top dv/common/obm_tb_pkg.sv -f rtl/obm.f \
                dv/common/obm_sram_1rw.sv dv/top/obm_top_tb.sv

$(eval $(call obm_test,top_mission,obm_top_tb,$(TOP_TB_FILES) -GCONFIG=0,+verilator+seed+21 +tests=e2e+abort_steps+corners+resets+each_reset+review))
$(eval $(call obm_test,top_detect,obm_top_tb,$(TOP_TB_FILES) -GCONFIG=1,+verilator+seed+22 +tests=detect))
$(eval $(call obm_test,top_model,obm_model_tb,-Idv/common dv/common/obm_tb_pkg.sv dv/top/obm_model_tb.sv,+verilator+seed+23))
$(eval $(call obm_run,top_domains,$(BUILD)/top_mission/Vobm_top_tb,+verilator+seed+24 +tests=empty_regs+empty_irq+inflight_sum))
$(eval $(call obm_run,top_domain_sched,$(BUILD)/top_mission/Vobm_top_tb,+verilator+seed+25 +tests=empty_sched))
$(eval $(call obm_run,top_domain_weights,$(BUILD)/top_mission/Vobm_top_tb,+verilator+seed+26 +tests=empty_weights))
$(eval $(call obm_run,top_inflight,$(BUILD)/top_detect/Vobm_top_tb,+verilator+seed+27 +tests=inflight_sum))
