# Run scheduler tests

SCHED_FILES := -Idv/common rtl/obm_pkg.sv rtl/obm_cmd_if.sv rtl/obm_evt_if.sv rtl/obm_sched_if.sv \
               rtl/obm_sched_first.sv rtl/obm_sched_min.sv rtl/obm_sched_select.sv \
               rtl/obm_scheduler.sv rtl/obm_scheduler_chk.sv dv/common/obm_tb_pkg.sv \
               dv/sched/obm_sched_tb.sv

$(eval $(call obm_test,sched,obm_sched_tb,$(SCHED_FILES),+verilator+seed+21))
