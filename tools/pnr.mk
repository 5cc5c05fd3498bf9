# Place and route (laypnr under the stock OpenROAD-flow-scripts) and the
# equivalence check of each routed netlist (eqcheck)
#
#   make pnr-UNIT      synthesis, layout, figures and equivalence of one unit
#   make pnr           every unit, then the gate-level checks
#   make -j3 pnr-units NUM_CORES=2
#                      every unit, three at a time
#   make pnr-table     the table of the layouts already in $(BUILD)/layout
#
# Each unit leaves its flow folder, figures and equivalence run in
# $(BUILD)/layout/UNIT. The settings are in syn/layout.

PNR_DIR      := $(BUILD)/layout
PNR_RUN      := tools/pnr_run.sh
PNR_EQUIV    := tools/pnr_equiv.sh
PNR_TABLE    := tools/pnr_table.py
PNR_TIMEOUT  ?= 7200
PNR_EQUIV_TIMEOUT ?= 1800

# Units and BPU parts that make pnr lays out, largest first
# The BPU is far past the size that one run takes, so its largest parts are
# laid out as tops of their own, and lvf_bpu_core holds the rest once its RTL
# exists. lvf_bpu keeps its target for a whole run. The FTQ is laid out at
# reduced size (SYN_REDUCED).
PNR_BPU_CORE := $(if $(wildcard rtl/bpu/lvf_bpu_core.sv),lvf_bpu_core)
PNR_UNITS ?= lvf_fetch_mem $(PNR_BPU_CORE) lvf_ifu lvf_ibuf lvf_uop_cache lvf_tage_sc \
  lvf_ftq_8 lvf_ftb lvf_commit lvf_regs lvf_ittage
PNR_TOPS := $(sort $(PNR_UNITS) $(SYN_UNITS) $(SYN_PARTS) $(SYN_REDUCED))

# Layout tops that synthesis does not list, with their file lists
# They are kept as hierarchy in make synth-kept and get port delays too.
PNR_OWN_TOPS := $(filter-out $(SYN_UNITS) $(SYN_PARTS) $(SYN_REDUCED),$(PNR_UNITS))
SYN_LISTS_lvf_bpu_core ?= rtl/common/common.f rtl/bpu/bpu.f
$(foreach t,$(PNR_OWN_TOPS),$(eval $(call lvf_synth_rules,$t,synth-$t)))

# Units whose synthesis keeps every register of the source
# Merged registers left their proofs against the RTL without an answer.
PNR_KEEP_REGISTERS ?= lvf_fetch_mem lvf_ftq_8
$(foreach t,$(PNR_KEEP_REGISTERS),$(eval $(SYN_DIR)/$t/run.txt: SYN_REGISTERS := keep))

# Libraries of the two corners for the figures
PNR_WC_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(SYN_MACRO_LIBS)
export PNR_WC_LIBS PNR_BC_LIBS

# One unit: synthesis with stages for the checker, layout, equivalence
# A reduced top is laid out under its own name, with the module of its unit.
#   $(call lvf_pnr_rules,TOP)
define lvf_pnr_rules
$(SYN_DIR)/$1/run.txt: SYN_STAGES := 1
$(PNR_DIR)/$1/run.txt: $(SYN_DIR)/$1/run.txt
	@$(PNR_RUN) $1 $(SYN_DIR)/$1 $(PNR_DIR)/$1 $(PNR_TIMEOUT) $(or $(SYN_MODULE_$1),$1)
$(PNR_DIR)/$1/equiv/verdict: $(PNR_DIR)/$1/run.txt
	@$(PNR_EQUIV) $1 $(SYN_DIR)/$1 $(PNR_DIR)/$1/flow/results/asap7/$1/base/6_final.v $(PNR_DIR)/$1/equiv $(PNR_EQUIV_TIMEOUT) $(or $(SYN_MODULE_$1),$1)
.PHONY: pnr-$1
pnr-$1: $(PNR_DIR)/$1/equiv/verdict
	@$(PNR_TABLE) $(PNR_DIR)/$1
endef

$(foreach t,$(PNR_TOPS),$(eval $(call lvf_pnr_rules,$t)))

# Every unit, then one table
# Each layout takes NUM_CORES threads (3 by default, syn/layout/config.mk), so
# make -j3 pnr-units NUM_CORES=2 runs three units at once.
.PHONY: pnr-units
pnr-units: $(PNR_UNITS:%=$(PNR_DIR)/%/equiv/verdict)
	@$(PNR_TABLE) --out $(PNR_DIR)/units.rst $(PNR_UNITS:%=$(PNR_DIR)/%)

.PHONY: pnr-table
pnr-table:
	@$(PNR_TABLE) --out $(PNR_DIR)/results.rst $(patsubst %/run.txt,%,$(wildcard $(PNR_TOPS:%=$(PNR_DIR)/%/run.txt)))

# Gate-level checks of the whole block's synthesized netlist (Poppy)
#
#   make pnr-gates-test    top_straight's program on the netlist
#   make pnr-gates-reset   reset from unknown state, control outputs known
#
# The netlist runs with the platform's cell models, whose timing is off, and
# the RAM macro models. The testbench leaves out the checks that read the
# design's own signals (dv/gates/netlist.f).

GATES_DIR    := $(BUILD)/gates
GATES_MODELS  = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GATES_CASE   := straight
GATES_TIMEOUT ?= 7200

$(GATES_DIR)/cells.f: $(SYN_DIR)/lvf_top/run.txt
	@mkdir -p $(@D)
	@grep -q '^status	done' $< || { echo "gates: synthesis of lvf_top did not finish"; rm -f $@; exit 1; }
	@printf '%s\n' $(abspath $(SYN_DIR)/lvf_top/netlist.v) \
	  $(sort $(wildcard $(GATES_MODELS)/*_RVT_*.v)) $(GATES_MODELS)/empty.v > $@

$(GATES_DIR)/top_straight/seed1/result: $(GATES_DIR)/cells.f $(TOP_CASES)/$(GATES_CASE).trace
	@SIM="$(SIM)" $(SIM_TEST) gates-top_straight 1 $(@D) tb "$(GATES_DIR)/cells.f dv/gates/netlist.f $(MACRO_LIST)" \
	  "$(TOP_MODEL)" "+elf=$(abspath $(TOP_CASES)/$(GATES_CASE).elf) +trace=$(abspath $(TOP_CASES)/$(GATES_CASE).trace) @no-cell-timing" \
	  $(GATES_TIMEOUT)

$(GATES_DIR)/reset_x/seed1/result: $(GATES_DIR)/cells.f
	@SIM="$(SIM)" $(SIM_TEST) gates-reset_x 1 $(@D) lvf_reset_x_tb "$(GATES_DIR)/cells.f dv/gates/reset_x.f $(MACRO_LIST)" \
	  "" "@no-cell-timing" $(GATES_TIMEOUT)

.PHONY: pnr-gates-test pnr-gates-reset
pnr-gates-test: $(GATES_DIR)/top_straight/seed1/result
	@$(SUMMARY) "gate-level top_straight" $(KNOWN_ISSUES) $^
pnr-gates-reset: $(GATES_DIR)/reset_x/seed1/result
	@$(SUMMARY) "gate-level reset from X" $(KNOWN_ISSUES) $^

# Every unit, then the gate-level checks
.PHONY: pnr
pnr: pnr-units
	@$(MAKE) --no-print-directory pnr-gates-test-and-reset

.PHONY: pnr-gates-test-and-reset
pnr-gates-test-and-reset: $(GATES_DIR)/top_straight/seed1/result $(GATES_DIR)/reset_x/seed1/result
	@$(SUMMARY) "gate-level checks" $(KNOWN_ISSUES) $^
