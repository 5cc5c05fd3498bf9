# Place and route (laypnr under the stock OpenROAD-flow-scripts) and the
# equivalence check of each routed netlist (eqcheck)
#
#   make pnr-UNIT      synthesis, layout, figures and equivalence of one unit
#   make pnr           every unit, smallest first, then the gate-level checks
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

# Units, smallest first
PNR_UNITS ?= lvf_regs lvf_commit lvf_ibuf lvf_uop_cache lvf_fetch_mem lvf_ifu lvf_ftq lvf_bpu

# Libraries of the two corners for the figures
PNR_WC_LIBS = $(SYN_CELL_LIBS) $(SYN_MACRO_LIBS)
PNR_BC_LIBS = $(subst _SS_,_FF_,$(SYN_CELL_LIBS)) $(SYN_MACRO_LIBS)
export PNR_WC_LIBS PNR_BC_LIBS

# One unit: synthesis with stages for the checker, layout, equivalence
#   $(call lvf_pnr_rules,TOP)
define lvf_pnr_rules
$(SYN_DIR)/$1/run.txt: SYN_STAGES := 1
$(PNR_DIR)/$1/run.txt: $(SYN_DIR)/$1/run.txt
	@$(PNR_RUN) $1 $(SYN_DIR)/$1 $(PNR_DIR)/$1 $(PNR_TIMEOUT)
$(PNR_DIR)/$1/equiv/verdict: $(PNR_DIR)/$1/run.txt
	@$(PNR_EQUIV) $1 $(SYN_DIR)/$1 $(PNR_DIR)/$1/flow/results/asap7/$1/base/6_final.v $(PNR_DIR)/$1/equiv $(PNR_EQUIV_TIMEOUT)
.PHONY: pnr-$1
pnr-$1: $(PNR_DIR)/$1/equiv/verdict
	@$(PNR_TABLE) $(PNR_DIR)/$1
endef

$(foreach t,$(PNR_UNITS),$(eval $(call lvf_pnr_rules,$t)))

# Units one after the other, as each run takes three threads
.PHONY: pnr-units
pnr-units:
	@for top in $(PNR_UNITS); do $(MAKE) --no-print-directory $(PNR_DIR)/$$top/equiv/verdict || exit 1; done
	@$(PNR_TABLE) --out $(PNR_DIR)/units.rst $(PNR_UNITS:%=$(PNR_DIR)/%)

.PHONY: pnr-table
pnr-table:
	@$(PNR_TABLE) --out $(PNR_DIR)/results.rst $(patsubst %/run.txt,%,$(wildcard $(PNR_UNITS:%=$(PNR_DIR)/%/run.txt)))
