# Signature unit testbench
SIGNATURE_FILES := -Idv/common rtl/obm_pkg.sv rtl/obm_misr_pkg.sv rtl/obm_test_if.sv \
                   rtl/obm_sig_if.sv rtl/obm_signature.sv rtl/obm_signature_chk.sv \
                   dv/common/obm_tb_pkg.sv dv/signature/obm_signature_model_pkg.sv \
                   dv/signature/obm_signature_bench.sv dv/signature/obm_signature_tb.sv

$(eval $(call obm_test,signature,obm_signature_tb,$(SIGNATURE_FILES),))
