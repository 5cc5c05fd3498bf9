# Lavenham-FE build and checks

SHELL := bash
.SHELLFLAGS := -o pipefail -c
.DEFAULT_GOAL := test
.DELETE_ON_ERROR:

BUILD ?= build
override BUILD := $(patsubst %/,%,$(BUILD))

include tools/flow.mk
include tools/synth.mk

FLATTEN      := dv/common/flatten_filelist.sh
RUN_CHECK    := dv/common/run_check.sh
SUMMARY      := dv/common/summary.sh
KNOWN_ISSUES := dv/known_issues.txt
CHECK_TIMEOUT ?= 900

# Lists added to every simulation and lint build
MACRO_LIST   := rtl/macros/macros.f
SIM_LISTS    := $(MACRO_LIST)

# Top-level build
ELAB_TOP      ?= lvf_top
ELAB_LIST     ?= rtl/lvf_top.f
ELAB_PARAMS   ?=
TOP_CHECKERS  ?= $(sort $(wildcard rtl/chk/*.f))

.PHONY: FORCE
FORCE:

# ---------------------------------------------------------------------------
# Registration macros, called from dv/*/tests.mk
# ---------------------------------------------------------------------------

# Register a simulation test
#   $(call lvf_sim_test,NAME,LISTS,TOP,C_SOURCES,SEEDS,PLUSARGS[,TIMEOUT_S])
# LISTS are file lists relative to the repository root. Nested -f and -F
# lists are flattened and repeated files dropped, and the macro models are
# always added. Each seed is
# one run in $(BUILD)/tests/NAME/seedN. PLUSARGS holds +plusargs for the
# testbench and @random-init=MODULE, which starts the registers of MODULE from
# random values drawn from the seed; it may not hold commas.
lvf_sim_test = $(eval $(call lvf_sim_test_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4),$(strip $5),$(strip $6),$(strip $7)))

define lvf_sim_test_rules
$(if $(filter $1,$(LVF_TESTS)),$(error test $1 is registered twice))
$(if $5,,$(error test $1 has no seed))
LVF_TESTS += $1
LVF_TEST_RESULTS_$1 := $(foreach s,$5,$(BUILD)/tests/$1/seed$s/result)
LVF_TEST_RESULTS += $$(LVF_TEST_RESULTS_$1)
$(foreach s,$5,$(eval $(call lvf_sim_seed_rule,$1,$s,$2,$3,$4,$6,$7)))
.PHONY: test-$1
test-$1: $$(LVF_TEST_RESULTS_$1)
	@$(SUMMARY) "test $1" $(KNOWN_ISSUES) $$^
endef

define lvf_sim_seed_rule
$(BUILD)/tests/$1/seed$2/result: FORCE
	@SIM="$(SIM)" $(SIM_TEST) $1 $2 $(BUILD)/tests/$1/seed$2 $4 "$3 $(SIM_LISTS)" "$5" "$6" $(or $7,$(SIM_TIMEOUT))
endef

# Register a lint build: shipped file lists and their top module
#   $(call lvf_lint_build,NAME,LISTS,TOP,CHECKER_LISTS[,TOP_PARAMETERS])
# Both linters read the lists with the macro models and the checkers.
# TOP_PARAMETERS are NAME=VALUE words for the top's parameters.
lvf_lint_build = $(eval $(call lvf_lint_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4),$(strip $5)))

# Register a lint build of a testbench: the lists its tests compile and its top
#   $(call lvf_lint_tb,NAME,LISTS,TOP)
# The build is named tb_NAME and adds the testbench options and waivers below.
lvf_lint_tb = $(eval $(call lvf_lint_rules,tb_$(strip $1),$(strip $2),$(strip $3),,,$(LINT_TB_VERILATOR),$(LINT_TB_SLANG)))

# Testbench lint options, each waiver with its reason
#   --timing: testbenches wait on delays and events.
#   BLKSEQ, PROCASSINIT: models and monitors use blocking assignments in
#   clocked processes and initialized process variables on purpose.
#   UNUSEDSIGNAL, UNUSEDPARAM: monitors take whole interfaces and packages
#   carry knobs that some tests leave unused.
#   WIDTHEXPAND, WIDTHTRUNC: models compute in int and longint and assign
#   to narrower design types.
#   MULTIDRIVEN, multiple-always-assigns: tests flip RAM and parity bits
#   through hierarchical writes into design flops and macro models.
#   DECLFILENAME: a testbench package file holds the package's classes.
#   VARHIDDEN: function arguments and helper locals reuse module-level names.
#   dv/common/lvf_tb_lint.vlt: single warnings, each with its reason.
#   width-trunc: as WIDTHTRUNC, cycle counts kept in longint go to int fields.
#   shift-count-overflow: the width-generic random word helpers shift by 32,
#   which empties a narrower word as intended.
#   int-bool-conv: int knobs and the model's int results are tested as
#   conditions.
#   case-redundant-default: unique cases on random draws end in a default.
#   shadow-value, shadow-hierarchy: constructors and helper locals reuse
#   member names, for example this.entries = entries.
#   unused-result: a queue entry already read is popped without its value.
LINT_TB_VERILATOR := --timing -Wno-BLKSEQ -Wno-PROCASSINIT -Wno-UNUSEDSIGNAL -Wno-UNUSEDPARAM \
                     -Wno-WIDTHEXPAND -Wno-WIDTHTRUNC -Wno-MULTIDRIVEN -Wno-DECLFILENAME \
                     -Wno-VARHIDDEN dv/common/lvf_tb_lint.vlt
LINT_TB_SLANG     := -Wno-multiple-always-assigns -Wno-width-trunc -Wno-shift-count-overflow \
                     -Wno-int-bool-conv -Wno-case-redundant-default -Wno-shadow-value \
                     -Wno-shadow-hierarchy -Wno-unused-result

define lvf_lint_rules
$(if $(filter $1,$(LVF_LINT_BUILDS)),$(error lint build $1 is registered twice))
LVF_LINT_BUILDS += $1
LVF_LINT_RESULTS += $(BUILD)/lint/$1/verilator/result $(BUILD)/lint/$1/slang/result
$(BUILD)/lint/$1/verilator/result: FORCE
	@mkdir -p $$(@D)
	@$(RUN_CHECK) lint-$1-verilator $$(@D) $(CHECK_TIMEOUT) \
	  --flatten "$2 $(MACRO_LIST) $4" $$(@D)/files.f \
	  $(LINT_VERILATOR) $6 --top-module $3 $(addprefix -G,$5) -f $$(@D)/files.f
$(BUILD)/lint/$1/slang/result: FORCE
	@mkdir -p $$(@D)
	@$(RUN_CHECK) lint-$1-slang $$(@D) $(CHECK_TIMEOUT) \
	  --flatten "$2 $(MACRO_LIST) $4" $$(@D)/files.f \
	  $(LINT_SLANG) $7 --top $3 $(addprefix -G,$5) -f $$(@D)/files.f
.PHONY: lint-$1
lint-$1: $(BUILD)/lint/$1/verilator/result $(BUILD)/lint/$1/slang/result
	@$(SUMMARY) "lint $1" $(KNOWN_ISSUES) $$^
endef

# ---------------------------------------------------------------------------
# Registered builds and tests
# ---------------------------------------------------------------------------

$(call lvf_lint_build,top,$(ELAB_LIST),$(ELAB_TOP),$(TOP_CHECKERS))

include dv/coverage/coverage.mk
include $(sort $(wildcard dv/*/tests.mk))
include dv/formal/formal.mk
include dv/top/verilator.mk
include tools/pnr.mk

# Testbench lint builds, with the lists their tests compile
$(call lvf_lint_tb,top,$(TOP_LISTS) dv/top/fetch_hold_monitor.f dv/top/local_monitor.f \
  dv/top/tb_uop_fill.f dv/top/tb_uop_parity.f,tb)
$(call lvf_lint_tb,ftq,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb)
$(call lvf_lint_tb,ftq_8,$(LVF_FTQ8_TB_LISTS),lvf_ftq_tb)
$(call lvf_lint_tb,bpu,$(LVF_BPU_TB_LISTS),lvf_bpu_tb)
$(call lvf_lint_tb,mem,$(LVF_MEM_TB_LISTS),lvf_mem_tb)
$(call lvf_lint_tb,tage,$(LVF_TAGE_TB_LISTS),lvf_tage_tb)
$(call lvf_lint_tb,local,$(LVF_LOCAL_TB_LISTS),lvf_local_tb)
$(call lvf_lint_tb,ras,$(LVF_RAS_TB_LISTS),lvf_ras_tb)
$(call lvf_lint_tb,sram,rtl/common/common.f dv/common/lvf_sram_tb.f,lvf_sram_tb)
$(call lvf_lint_tb,fifo,rtl/common/common.f rtl/chk/common_chk.f dv/common/lvf_fifo_tb.f,lvf_fifo_tb)
$(call lvf_lint_tb,plru,rtl/common/common.f dv/common/lvf_plru_tb.f,lvf_plru_tb)

# ---------------------------------------------------------------------------
# lint, test
# ---------------------------------------------------------------------------

.PHONY: lint
lint: $(LVF_LINT_RESULTS)
	@$(SUMMARY) lint $(KNOWN_ISSUES) $^

.PHONY: test
test: $(LVF_TEST_RESULTS)
	@$(SUMMARY) tests $(KNOWN_ISSUES) $^

.PHONY: list-tests
list-tests:
	@printf '%s\n' $(LVF_TESTS)

# ---------------------------------------------------------------------------
# elab: the whole design as synthesis reads it, macros as black boxes
# ---------------------------------------------------------------------------

ELAB_MACROS = $(shell $(FLATTEN) $(MACRO_LIST))

.PHONY: elab
elab: $(BUILD)/elab/result
	@$(SUMMARY) elab $(KNOWN_ISSUES) $^

$(BUILD)/elab/result: FORCE
	@mkdir -p $(@D)
	@$(RUN_CHECK) elab-$(ELAB_TOP) $(@D) $(CHECK_TIMEOUT) \
	  --flatten "$(ELAB_LIST)" $(@D)/files.f \
	  $(ELAB_LINT) --top $(ELAB_TOP) $(addprefix -G ,$(ELAB_PARAMS)) $(ELAB_BLACKBOX) -f $(@D)/files.f

# ---------------------------------------------------------------------------
# layout-sdc: port delays of each unit from the whole block's synthesis
# ---------------------------------------------------------------------------

PORT_UNITS  ?= $(SYN_UNITS) $(SYN_PARTS) $(filter-out $(SYN_REDUCED),$(PNR_OWN_TOPS))
PORT_KEPT   := $(SYN_DIR)/lvf_top_kept
PORT_OUT    ?= syn/layout
PORT_LOG    := $(BUILD)/layout_sdc.log

# Margins added to the maximum delays and taken off the minimum delays
PORT_SETUP_MARGIN ?= 100
PORT_HOLD_MARGIN  ?= 20

# Fast corner for the minimum delays
# The RAM macros have one timing model, which both corners read.
PORT_FF_CELL_LIBS = $(subst _SS_,_FF_,$(SYN_CELL_LIBS))
PORT_FF_MINIMUMS := $(BUILD)/layout_sdc_ff.tsv

# Settings of the FF and SS runs
PORT_SETTINGS = PORT_NETLIST=$(PORT_KEPT)/netlist.v PORT_BLOCK_SDC=$(SYN_SDC) \
  PORT_UNIT_SDC=syn/layout/clock.sdc PORT_OUT=$(PORT_OUT) PORT_TARGET=layout-sdc \
  PORT_UNITS="$(PORT_UNITS)" PORT_PERIOD=3000 \
  PORT_SETUP_MARGIN=$(PORT_SETUP_MARGIN) PORT_HOLD_MARGIN=$(PORT_HOLD_MARGIN) \
  PORT_CELL_LIBS="$(SYN_CELL_LIBS)" PORT_FF_CELL_LIBS="$(PORT_FF_CELL_LIBS)" \
  PORT_MACRO_LIBS="$(SYN_MACRO_LIBS)" PORT_FF_MINIMUMS=$(PORT_FF_MINIMUMS)

.PHONY: layout-sdc
layout-sdc:
	@grep -qs '^status	done' $(PORT_KEPT)/run.txt || \
	  { echo "layout-sdc: no finished run of make synth-kept in $(PORT_KEPT)"; exit 1; }
	@mkdir -p $(BUILD) $(PORT_OUT)
	@rm -f $(PORT_FF_MINIMUMS)
	@echo "layout-sdc: timing $(PORT_KEPT)/netlist.v at FF and then SS, log in $(PORT_LOG)"
	@$(PORT_SETTINGS) PORT_CORNER=FF \
	  sta -no_init -exit syn/layout/port_delays.tcl 2>&1 | tee $(PORT_LOG) | grep '^port_delays'
	@$(PORT_SETTINGS) PORT_CORNER=SS \
	  sta -no_init -exit syn/layout/port_delays.tcl 2>&1 | tee -a $(PORT_LOG) | grep '^port_delays'

# ---------------------------------------------------------------------------
# mutants: each row of the table applied to a copy of the tree and run
# ---------------------------------------------------------------------------

MUTANT_TABLE ?= dv/mutants/mutants.tsv
MUTANT_UNITS_CI ?= dv/mutants/units_in_ci.txt
MUTANT_RUN := dv/mutants/run_mutant.sh
MUTANT_COUNT := dv/mutants/count_results.sh

# Read the rows: id and unit
mutant_rows = $(shell test -f $(MUTANT_TABLE) && awk -F'\t' 'NR > 1 && $$1 != "" {print $$1 ":" $$2}' $(MUTANT_TABLE))
MUTANT_ROWS := $(mutant_rows)
MUTANT_CI_UNITS := $(strip $(shell test -f $(MUTANT_UNITS_CI) && sed 's/#.*//' $(MUTANT_UNITS_CI)))
MUTANT_IDS := $(strip $(foreach r,$(MUTANT_ROWS),$(firstword $(subst :, ,$r))))
MUTANT_CI_IDS := $(strip $(foreach r,$(MUTANT_ROWS),$(if $(filter $(lastword $(subst :, ,$r)),$(MUTANT_CI_UNITS)),$(firstword $(subst :, ,$r)))))

$(BUILD)/mutants/%/result: FORCE
	+@$(MUTANT_RUN) $* $(BUILD)/mutants/$* $(abspath $(MUTANT_TABLE))

.PHONY: mutants
mutants: $(MUTANT_IDS:%=$(BUILD)/mutants/%/result)
	@$(if $(MUTANT_IDS),$(MUTANT_COUNT) mutants $^ && $(SUMMARY) mutants $(KNOWN_ISSUES) $^,echo "mutants: $(MUTANT_TABLE) has no rows yet, nothing was run")

.PHONY: mutants-ci
mutants-ci: $(MUTANT_CI_IDS:%=$(BUILD)/mutants/%/result)
	@$(if $(MUTANT_CI_IDS),$(MUTANT_COUNT) "mutants of $(MUTANT_CI_UNITS)" $^ && $(SUMMARY) "mutants of $(MUTANT_CI_UNITS)" $(KNOWN_ISSUES) $^,echo "mutants-ci: no mutant rows for the units in $(MUTANT_UNITS_CI) ($(or $(MUTANT_CI_UNITS),none listed)), nothing was run")

# ---------------------------------------------------------------------------
# Result files of each goal, for a summary across goals
# ---------------------------------------------------------------------------

RESULTS_lint := $(LVF_LINT_RESULTS)
RESULTS_test := $(LVF_TEST_RESULTS)
RESULTS_elab := $(BUILD)/elab/result
RESULTS_mutants := $(MUTANT_IDS:%=$(BUILD)/mutants/%/result)
RESULTS_mutants-ci := $(MUTANT_CI_IDS:%=$(BUILD)/mutants/%/result)

.PHONY: print-results
print-results:
	@printf '%s\n' $(foreach goal,$(GOALS),$(RESULTS_$(goal)))

.PHONY: clean
clean:
	rm -rf $(BUILD)
