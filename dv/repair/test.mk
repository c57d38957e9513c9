# Repair block top-level tests: boot, soft repair, programming, chain faults, resets, errors

REPAIR_TB_FILES := -Wno-IMPURE -Idv/common -Idv/repair -f rtl/obm_repair.f \
                   -f rtl/obm_ram_generic.f -f rtl/obm_repair_chk.f dv/common/obm_tb_pkg.sv \
                   dv/repair/obm_repair_ref_pkg.sv dv/repair/obm_repair_fuse_model.sv \
                   dv/repair/obm_repair_tb.sv
REPAIR_RUN      := +verilator+seed+31
REPAIR_IMAGE    := dv/tests/cases/repair_fuse_image128.hex

# The testbench's tasks stay out of line (no_inline_task), because Verilator otherwise copies
# every task into the initial block's coroutine at each call, one C++ file of 31 MB that took
# five minutes at -O0. Such a task reads the testbench's signals by reference, which IMPURE
# warns of. Every run is short, so these builds compile at -O0.
QUICK_BUILDS += repair_boot repair_image repair_boot128 repair_div1

# Six memories, two slots and sixteen fuse words, the first test builds it
$(eval $(call obm_test,repair_boot,obm_repair_tb,$(REPAIR_TB_FILES) -GCONFIG=0,$(REPAIR_RUN) +test=boot +watchdog=200000))

# Further tests on the small build
# $(1) name, $(2) run arguments
define obm_repair_run
$(call obm_run,repair_$(1),$(BUILD)/repair_boot/Vobm_repair_tb,$(REPAIR_RUN) +test=$(1) $(2))
endef

$(eval $(call obm_repair_run,soft,+watchdog=200000))
$(eval $(call obm_repair_run,program,+watchdog=600000))
$(eval $(call obm_repair_run,verify,+watchdog=600000))
$(eval $(call obm_repair_run,abort,+watchdog=600000))
$(eval $(call obm_repair_run,chain,+watchdog=400000))
$(eval $(call obm_repair_run,reset,+watchdog=400000))
$(eval $(call obm_repair_run,full,+watchdog=600000))
$(eval $(call obm_repair_run,lock,+watchdog=800000))
$(eval $(call obm_repair_run,commands,+watchdog=200000))
$(eval $(call obm_repair_run,stream,+watchdog=200000))
$(eval $(call obm_repair_run,regs,+watchdog=200000))
$(eval $(call obm_repair_run,corners,+watchdog=200000))
$(eval $(call obm_repair_run,random,+watchdog=800000))
$(eval $(call obm_repair_run,loader,+watchdog=400000))
$(eval $(call obm_repair_run,stalls,+watchdog=200000))
$(eval $(call obm_repair_run,remap,+watchdog=200000))
$(eval $(call obm_repair_run,timing,+watchdog=600000))
$(eval $(call obm_repair_run,slots_ready,+watchdog=200000))
$(eval $(call obm_repair_run,pgm_not_blank,+watchdog=400000))

# Boot with every shift of a pass held to CHAIN_DIV cycles
$(eval $(call obm_run,repair_rate,$(BUILD)/repair_boot/Vobm_repair_tb,$(REPAIR_RUN) +test=boot +shift_rate +watchdog=200000))

# 128 memories of mixed geometry booting from a generated fuse image
$(eval $(call obm_test,repair_image,obm_repair_tb,$(REPAIR_TB_FILES) -GCONFIG=1,$(REPAIR_RUN) +test=image +fuse_image=$(REPAIR_IMAGE) +watchdog=600000))

# Boot of the mixed build with every shift of a pass held to CHAIN_DIV cycles
$(eval $(call obm_run,repair_image_rate,$(BUILD)/repair_image/Vobm_repair_tb,$(REPAIR_RUN) +test=boot +shift_rate +watchdog=200000))

# 128 memories with the longest segment, 49 bits each, for the boot time at blank fuses
$(eval $(call obm_test,repair_boot128,obm_repair_tb,$(REPAIR_TB_FILES) -GCONFIG=2,$(REPAIR_RUN) +test=boot +watchdog=200000))

# The small build at one cycle per chain shift, for the strobe spacing and the shift rate
$(eval $(call obm_test,repair_div1,obm_repair_tb,$(REPAIR_TB_FILES) -GCONFIG=0 -GCHAIN_DIV=1,$(REPAIR_RUN) +test=boot +shift_rate +watchdog=200000))
$(eval $(call obm_run,repair_div1_chain,$(BUILD)/repair_div1/Vobm_repair_tb,$(REPAIR_RUN) +test=chain +shift_rate +watchdog=400000))
