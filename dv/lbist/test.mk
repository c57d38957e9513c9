# Logic BIST block top-level tests: sessions against the reference model, the stream, the
# handshake, resets, registers and the interrupt

# The testbench's tasks stay out of line (no_inline_task), because Verilator otherwise copies
# every task into the initial block's coroutine at each call, which made its C++ six times
# larger. Such a task reads the testbench's signals by reference, which IMPURE warns of.
LBIST_TB_FILES := -Wno-IMPURE -Idv/common -Idv/lbist rtl/obm_lbist_lint.vlt -f rtl/obm_lbist.f \
                  -f rtl/obm_lbist_chk.f dv/common/obm_tb_pkg.sv dv/lbist/obm_lbist_ref_pkg.sv \
                  dv/lbist/obm_lbist_core.sv dv/lbist/obm_lbist_tb.sv

# Each run is short and the testbench's tasks compile slowly at -O1
QUICK_BUILDS += lbist lbist_c1 lbist_c512 lbist_nodet lbist_w96

# Build one testbench binary without a run of its own
# $(1) build name, $(2) parameters and flags
obm_lbist_build = $(call obm_build,$(1),obm_lbist_tb,$(LBIST_TB_FILES) $(2))

# 64 chains of 8 to 16 flops, every other parameter at its default
$(eval $(call obm_lbist_build,lbist,))

# One chain of 40 flops, ring and MISR of 32, three channel bits, two signatures
$(eval $(call obm_lbist_build,lbist_c1,-GNUM_CHAINS=1 -GCHAIN_LEN=40 -GMAX_SHIFT=48 -GRING_W=32 \
  -GMISR_W=32 -GNUM_INPUTS=3 -GNUM_SIGS=2))

# 512 chains of 16 to 32 flops folded into a MISR of 96, ring of 128, 16 channel bits
$(eval $(call obm_lbist_build,lbist_c512,-GNUM_CHAINS=512 -GCHAIN_LEN=32 -GMAX_SHIFT=64 \
  -GRING_W=128 -GMISR_W=96 -GNUM_INPUTS=16 -GNUM_SIGS=16))

# 100 chains of 12 to 24 flops on a MISR of 128 wider than the chain count, ring of 96
$(eval $(call obm_lbist_build,lbist_w96,-GNUM_CHAINS=100 -GCHAIN_LEN=24 -GMAX_SHIFT=32 \
  -GRING_W=96 -GMISR_W=128 -GNUM_INPUTS=5 -GNUM_SIGS=4))

# DET_EN 0 with DEFAULT_SIGS and DEFAULT_MASK of the model's core for the default session, which
# the default build's binary writes, so the power-on self test passes from start_i alone
$(eval $(call obm_lbist_build,lbist_nodet,-GDET_EN=0 -I$(BUILD)/lbist_nodet +define+OBL_POST_DEFAULTS))

$(BUILD)/lbist_nodet/obm_lbist_post.svh: $(BUILD)/lbist/Vobm_lbist_tb
	@mkdir -p $(BUILD)/lbist_nodet
	@echo "generate: $@"
	@$< +verilator+seed+90 +verilator+coverage+file+$(BUILD)/lbist_nodet/post_sigs_coverage.dat \
	  +test=post_sigs +post_file=$@.new > $(BUILD)/lbist_nodet/post_sigs.log 2>&1 \
	  || { tail -20 $(BUILD)/lbist_nodet/post_sigs.log; exit 1; }
	@grep -q "^TEST PASSED" $(BUILD)/lbist_nodet/post_sigs.log \
	  || { tail -20 $(BUILD)/lbist_nodet/post_sigs.log; echo "FAILED: power-on signatures"; exit 1; }
	@mv $@.new $@

$(BUILD)/lbist_nodet/Vobm_lbist_tb: $(BUILD)/lbist_nodet/obm_lbist_post.svh

# One run of a build
# $(1) test name after lbist_, $(2) build, $(3) seed, $(4) test, $(5) watchdog in cycles
define obm_lbist_run
$(call obm_run,lbist_$(1),$(BUILD)/$(2)/Vobm_lbist_tb,+verilator+seed+$(3) +test=$(4) +watchdog=$(5))
endef

$(eval $(call obm_lbist_run,pr_pass,lbist,101,pr_pass,400000))
$(eval $(call obm_lbist_run,det_pass,lbist,102,det_pass,200000))
$(eval $(call obm_lbist_run,fault,lbist,103,fault,200000))
$(eval $(call obm_lbist_run,interval,lbist,104,interval,200000))
$(eval $(call obm_lbist_run,ldr1,lbist,105,ldr1,100000))
$(eval $(call obm_lbist_run,ldr2,lbist,106,ldr2,100000))
$(eval $(call obm_lbist_run,ldr3,lbist,107,ldr3,200000))
$(eval $(call obm_lbist_run,ldr4,lbist,108,ldr4,200000))
$(eval $(call obm_lbist_run,ldr5,lbist,109,ldr5,200000))
$(eval $(call obm_lbist_run,resets,lbist,110,resets,200000))
$(eval $(call obm_lbist_run,drops,lbist,111,drops,200000))
$(eval $(call obm_lbist_run,meets,lbist,112,meets,200000))
$(eval $(call obm_lbist_run,starts,lbist,113,starts,100000))
$(eval $(call obm_lbist_run,cfg_mid,lbist,114,cfg_mid,100000))
$(eval $(call obm_lbist_run,stream_early,lbist,115,stream_early,100000))
$(eval $(call obm_lbist_run,starve,lbist,116,starve,200000))
$(eval $(call obm_lbist_run,bad_header,lbist,117,header,200000))
$(eval $(call obm_lbist_run,apb_first,lbist,118,apb_first,10000))
$(eval $(call obm_lbist_run,cfg_check,lbist,119,cfg_check,200000))
$(eval $(call obm_lbist_run,regs,lbist,120,regs,50000))
$(eval $(call obm_lbist_run,irq,lbist,121,irq,100000))
$(eval $(call obm_lbist_run,counters,lbist,122,counters,100000))
$(eval $(call obm_lbist_run,c1_pr,lbist_c1,131,pr_pass,200000))
$(eval $(call obm_lbist_run,c1_det,lbist_c1,132,det_pass,200000))
$(eval $(call obm_lbist_run,c1_regs,lbist_c1,133,regs,50000))
$(eval $(call obm_lbist_run,c512_pr,lbist_c512,141,pr_pass,200000))
$(eval $(call obm_lbist_run,c512_mask,lbist_c512,142,ldr2,100000))
$(eval $(call obm_lbist_run,c512_regs,lbist_c512,143,regs,50000))
$(eval $(call obm_lbist_run,w96_pr,lbist_w96,161,pr_pass,200000))
$(eval $(call obm_lbist_run,w96_det,lbist_w96,162,det_pass,200000))
$(eval $(call obm_lbist_run,w96_fault,lbist_w96,163,fault,200000))
$(eval $(call obm_lbist_run,w96_regs,lbist_w96,164,regs,50000))
$(eval $(call obm_lbist_run,post,lbist_nodet,151,post,100000))
$(eval $(call obm_lbist_run,nodet,lbist_nodet,152,nodet,100000))
$(eval $(call obm_lbist_run,nodet_cfg_check,lbist_nodet,153,cfg_check,200000))
$(eval $(call obm_lbist_run,dead_abort,lbist,160,dead_abort,200000))

-include dv/lbist/probes.mk
