# Line, branch and cover-point coverage under Verilator

COV_DIR      := $(BUILD)/coverage
COV_RUN      := dv/top/verilator_test.sh
COV_REPORT   := dv/coverage/coverage_report.py
COV_EXCLUDE  := dv/coverage/exclusions.txt
COV_KNOWN    := $(COV_DIR)/known_issues.txt
COV_JOBS     ?= 4
COV_BUILD_TIMEOUT ?= 3600
COV_TIMEOUT  ?= $(SIM_TIMEOUT)

# Build options
#   As for the Verilator flow of the top-level tests (dv/top/verilator.mk),
#   with line and branch points (--coverage-line) and the cover properties
#   (--coverage-user). SIDEEFFECT is off because the coverage counters in
#   a package function make it look impure where a checker calls it in
#   $past. UNOPTFLAT is off because the counters keep Verilator from
#   splitting the chained parcel signals of predecode, which costs only
#   speed. -fno-dfg works around Verilator dropping a variable of its
#   dataflow pass that an assertion still samples, which the C++ compiler
#   then refuses in the memory-side build. The C++ is compiled at -O1
#   to shorten the top-level builds, which take most of the target's time.
#   coverage.vlt turns the points off outside the shipped RTL. Every
#   binary is named Vtb for the run script.
COV_CONFIG   := dv/coverage/coverage.vlt
COV_FLAGS    := --binary --timing --assert --x-initial unique -Wno-lint -Wno-MULTIDRIVEN \
                -Wno-SIDEEFFECT -Wno-UNOPTFLAT -fno-dfg -CFLAGS -O1 --coverage-line --coverage-user -o Vtb $(abspath $(COV_CONFIG))

# Cover modules of each unit, added to every build that reads the unit
COV_COVERS_rtl/lvf_top.f     := dv/coverage/cover_top.f
COV_COVERS_rtl/ftq/ftq.f     := dv/coverage/cover_ftq.f
COV_COVERS_rtl/mem/mem.f     := dv/coverage/cover_mem.f
COV_COVERS_rtl/bpu/bpu.f     := dv/coverage/cover_bpu.f

# Start the two top-level builds, the longest, ahead of the unit builds
coverage: $(COV_DIR)/build/tb/obj/Vtb $(COV_DIR)/build/tb_uop_parity/obj/Vtb

# Tests that cannot run under Verilator, from the exclusion file
COV_SKIPPED  := $(shell awk -F'\t' '$$1 == "test" {print $$2}' $(COV_EXCLUDE) 2>/dev/null)

# Register every simulation test for coverage too. The test's own rules are
# made first, by the plain registration macro.
$(eval lvf_cov_plain_sim_test = $(value lvf_sim_test))
lvf_sim_test = $(call lvf_cov_plain_sim_test,$1,$2,$3,$4,$5,$6,$7)$(if $(filter $(strip $1),$(COV_SKIPPED)),,$(eval $(call lvf_cov_test_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4),$(strip $5),$(strip $6),$(strip $7))))

# One build for each testbench, named after its last file list
#   $(call lvf_cov_build,KEY,LISTS,TOP,C_SOURCES)
define lvf_cov_build
COV_BUILD_$1 := $2 $3 $4
COV_BUILDS += $1
$(COV_DIR)/build/$1/files.f: FORCE
	@mkdir -p $$(@D)
	@{ echo $(COV_FLAGS) --top-module $3 && $(FLATTEN) $2 $(SIM_LISTS) $(foreach l,$2,$(COV_COVERS_$l)); } >$$@.new \
	  || { rm -f $$@ $$@.new; echo "FAIL  coverage build $1: file lists did not flatten"; exit 1; }
	@cmp -s $$@.new $$@ && rm -f $$@.new || mv -f $$@.new $$@
$(COV_DIR)/build/$1/obj/Vtb: $(COV_DIR)/build/$1/files.f $(COV_CONFIG) $4 $$(wildcard $$(filter-out %verilator_bin,$$(shell cut -sd: -f2 $(COV_DIR)/build/$1/obj/V$3__ver.d 2>/dev/null)))
	@rm -f $$@
	@MAKEFLAGS= $(RUN_CHECK) coverage-build-$1 $(COV_DIR)/build/$1 $(COV_BUILD_TIMEOUT) \
	  $(VERILATOR) -j $(COV_JOBS) --build-jobs $(COV_JOBS) -Mdir $$(@D) -f $$< $(abspath $4)
endef

# Refuse a build key read with other lists, top or C sources
lvf_cov_same = $(if $(filter-out $(COV_BUILD_$1),$2)$(filter-out $2,$(COV_BUILD_$1)),$(error coverage build $1 is read with two sets of lists))

# Runs of one test, one a seed
#   $(call lvf_cov_test_rules,NAME,LISTS,TOP,C_SOURCES,SEEDS,PLUSARGS,TIMEOUT_S)
define lvf_cov_test_rules
$(if $(COV_BUILD_$(call lvf_cov_key,$2)),$(call lvf_cov_same,$(call lvf_cov_key,$2),$2 $3 $4),$(eval $(call lvf_cov_build,$(call lvf_cov_key,$2),$2,$3,$4)))
COV_TESTS += $1
$(foreach s,$5,$(eval $(call lvf_cov_seed_rule,$1,$s,$(call lvf_cov_key,$2),$6,$7)))
endef

lvf_cov_key = $(basename $(notdir $(lastword $1)))

define lvf_cov_seed_rule
COV_RESULTS += $(COV_DIR)/runs/$1/seed$2/result
coverage: $(COV_DIR)/runs/$1/seed$2/result
$(COV_DIR)/runs/$1/seed$2/result: $(COV_DIR)/build/$3/obj/Vtb $(patsubst $(CURDIR)/%,%,$(patsubst +trace=%,%,$(filter +trace=%,$4))) FORCE
	@rm -f $$(@D)/coverage.dat
	@$(COV_RUN) $1 $2 $$(@D) $(abspath $(COV_DIR)/build/$3) "$4" $(or $5,$(COV_TIMEOUT))
endef

# Known issues of make test and those of the coverage runs alone
$(COV_KNOWN): $(KNOWN_ISSUES) dv/coverage/known_issues.txt
	@mkdir -p $(@D)
	@cat $^ >$@

# Merge the runs and write the report. The summary judges the runs against
# the known issues, and the report fails on a figure under its target, a
# cover point never hit, a missing coverage file or a line it cannot read.
.PHONY: coverage
coverage: $(COV_KNOWN)
	@status=0; \
	$(SUMMARY) "coverage runs" $(COV_KNOWN) $(COV_RESULTS) || status=1; \
	echo "---- coverage report"; \
	python3 $(COV_REPORT) --exclusions $(COV_EXCLUDE) --known $(COV_KNOWN) \
	  --out $(COV_DIR) $(COV_RESULTS) || status=1; \
	exit $$status

.PHONY: cov-list
cov-list:
	@printf '%s\n' $(COV_TESTS)

RESULTS_coverage = $(COV_RESULTS)
