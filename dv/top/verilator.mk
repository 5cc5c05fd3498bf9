# Top-level tests under Verilator

VL_TOP_DIR     := $(BUILD)/verilator/top
VL_TOP_MODEL   := $(VL_TOP_DIR)/obj/Vtb
VL_TOP_RUN     := dv/top/verilator_test.sh
VL_KNOWN       := $(BUILD)/verilator/known_issues.txt
VL_JOBS        ?= 2
VL_TIMEOUT     ?= $(SIM_TIMEOUT)
VL_SMOKE       ?= top_straight top_registers top_loops top_random_1 top_smc top_paging top_reset

# Build options
#   -Wno-lint: the design is linted by its own check, and the testbench is not
#   held to lint rules. -Wno-MULTIDRIVEN: the parity test flips bits of the
#   cache arrays from the testbench, beside the writes of the array models.
VL_TOP_FLAGS   := --binary --timing --assert --x-initial unique --top-module tb -Wno-lint -Wno-MULTIDRIVEN

# Rebuild when a source of the last build changed
VL_TOP_DEPS    := $(wildcard $(filter-out %verilator_bin,$(shell cut -sd: -f2 $(VL_TOP_MODEL)__ver.d 2>/dev/null)))

# Write the options and file list, touching the file only when they change
$(VL_TOP_DIR)/files.f: FORCE
	@mkdir -p $(@D)
	@{ echo $(VL_TOP_FLAGS) && $(FLATTEN) $(TOP_LISTS) $(SIM_LISTS); } >$@.new \
	  || { rm -f $@ $@.new; echo "FAIL  vl-build-top  file lists did not flatten"; exit 1; }
	@cmp -s $@.new $@ && rm -f $@.new || mv -f $@.new $@

# Build the testbench, model and checkers into one binary
# MAKEFLAGS is cleared so that Verilator's own make takes --build-jobs.
$(VL_TOP_MODEL): $(VL_TOP_DIR)/files.f $(TOP_MODEL) $(VL_TOP_DEPS)
	@rm -f $@
	@MAKEFLAGS= $(RUN_CHECK) vl-build-top $(VL_TOP_DIR) $(CHECK_TIMEOUT) \
	  $(VERILATOR) -j $(VL_JOBS) --build-jobs $(VL_JOBS) -Mdir $(@D) -f $(VL_TOP_DIR)/files.f $(abspath $(TOP_MODEL))

# Known issues of the registered tests, under their Verilator names
$(VL_KNOWN): $(KNOWN_ISSUES)
	@mkdir -p $(@D)
	@sed -E 's/^([^#[:space:]])/vl-\1/' $< >$@

.PHONY: vl-build
vl-build: $(VL_TOP_MODEL)

# Register a top-level test under Verilator
define vl_top_test_rules
VL_RESULTS_$1 := $(foreach s,$(LVF_TOP_SEEDS_$1),$(BUILD)/verilator/tests/$1/seed$s/result)
VL_RESULTS += $$(VL_RESULTS_$1)
$(foreach s,$(LVF_TOP_SEEDS_$1),$(eval $(call vl_top_seed_rule,$1,$s)))
.PHONY: vl-test-$1
vl-test-$1: $$(VL_RESULTS_$1) $(VL_KNOWN)
	@$(SUMMARY) "verilator test $1" $(VL_KNOWN) $$(VL_RESULTS_$1)
endef

define vl_top_seed_rule
$(BUILD)/verilator/tests/$1/seed$2/result: $(VL_TOP_MODEL) $(TOP_CASES)/$(LVF_TOP_CASE_$1).trace FORCE
	@$(VL_TOP_RUN) vl-$1 $2 $$(@D) $(abspath $(VL_TOP_DIR)) \
	  "+elf=$(abspath $(TOP_CASES)/$(LVF_TOP_CASE_$1).elf) +trace=$(abspath $(TOP_CASES)/$(LVF_TOP_CASE_$1).trace) $(LVF_TOP_ARGS_$1)" \
	  $(VL_TIMEOUT)
endef

$(foreach t,$(LVF_TOP_TESTS),$(eval $(call vl_top_test_rules,$t)))

# Smoke set and every test
.PHONY: vl-smoke
vl-smoke: $(foreach t,$(VL_SMOKE),$(VL_RESULTS_$t)) $(VL_KNOWN)
	@$(if $(filter-out $(LVF_TOP_TESTS),$(VL_SMOKE)),echo "FAIL  vl-smoke: not registered: $(filter-out $(LVF_TOP_TESTS),$(VL_SMOKE))"; exit 1)
	@$(SUMMARY) "verilator smoke" $(VL_KNOWN) $(foreach t,$(VL_SMOKE),$(VL_RESULTS_$t))

.PHONY: vl-test
vl-test: $(VL_RESULTS) $(VL_KNOWN)
	@$(SUMMARY) "verilator tests" $(VL_KNOWN) $(VL_RESULTS)

# Result files of each goal, for a summary across goals
RESULTS_vl-smoke = $(foreach t,$(VL_SMOKE),$(VL_RESULTS_$t))
RESULTS_vl-test = $(VL_RESULTS)
