# Coverage of the RTL over the tests that build it

# Every build of these tests counts lines and the test plan's cover points. Tests that
# build no RTL are left out. So are the 128-array system builds, the main system build
# that the fairness runs share and the fault detection build, because the counters make
# their long runs two to three times slower and the merged figures are the same without
# them.
COVERAGE_PATTERNS := wrapper tile_% signature net_% sched regs% sys_% top_% repair% lbist%
COVERAGE_EXCLUDE  := sys_header top_model sys_regs top_detect repair_header repair_ana_model \
                     lbist_header

# Each block binds cover points of its own into its units
obm_cover_files = dv/coverage/obm_cover.vlt \
                  $(if $(filter repair%,$(1)),dv/coverage/obm_repair_cover.sv,\
                    $(if $(filter lbist%,$(1)),dv/coverage/obm_lbist_cover.sv,dv/coverage/obm_cover.sv))
obm_cover_flags = --coverage-line --coverage-user $(call obm_cover_files,$(1))

obm_covered = $(filter-out $(COVERAGE_EXCLUDE),$(filter $(COVERAGE_PATTERNS),$(1)))

# Filled by the test macros: covered binaries, and every run of one
COVERED_BINARIES :=
COVERAGE_TESTS   :=
REPAIR_COVERAGE_TESTS :=
LBIST_COVERAGE_TESTS :=
