# ASAP7 RAM mapping against a plain reference
RAM_ASAP7_FILES := -Idv/common -f syn/obm_ram_asap7.f dv/common/obm_tb_pkg.sv \
                   dv/ram/obm_ram_bench.sv dv/ram/obm_ram_tb.sv

$(eval $(call obm_test,ram,obm_ram_tb,$(RAM_ASAP7_FILES),))

# Rebuild when the mapping or a macro model changes
$(BUILD)/ram/Vobm_ram_tb: syn/obm_ram_asap7.f $(wildcard syn/asap7/*.sv)
