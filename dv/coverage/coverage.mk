# Coverage of the RTL over the tests that build it

# Every build of these tests counts lines and the test plan's cover points. Tests that
# build no RTL are left out. So are the 128-array system builds, the main system build
# that the fairness runs share and the fault detection build, because the counters make
# their long runs two to three times slower and the merged figures are the same without
# them.
COVERAGE_PATTERNS := wrapper tile_% signature net_% sched regs% sys_% top_% repair%
COVERAGE_EXCLUDE  := sys_header top_model sys_regs top_detect repair_header repair_ana_model
COVER_FILES       := dv/coverage/obm_cover.vlt dv/coverage/obm_cover.sv
COVER_FLAGS       := --coverage-line --coverage-user $(COVER_FILES)

# The repair block has cover points of its own, bound into its units
REPAIR_COVER_FILES := dv/coverage/obm_cover.vlt dv/coverage/obm_repair_cover.sv
REPAIR_COVER_FLAGS := --coverage-line --coverage-user $(REPAIR_COVER_FILES)

obm_cover_files = $(if $(filter repair%,$(1)),$(REPAIR_COVER_FILES),$(COVER_FILES))
obm_cover_flags = $(if $(filter repair%,$(1)),$(REPAIR_COVER_FLAGS),$(COVER_FLAGS))

obm_covered = $(filter-out $(COVERAGE_EXCLUDE),$(filter $(COVERAGE_PATTERNS),$(1)))

# Filled by the test macros: covered binaries, and every run of one
COVERED_BINARIES :=
COVERAGE_TESTS   :=
REPAIR_COVERAGE_TESTS :=
