# Synthesis and timing (gatesyn)
#
#   make synth             the whole block, lvf_top, at full size
#   make synth-TOP         one unit top, for TOP in $(SYN_UNITS), one part in
#                          $(SYN_PARTS) or one reduced top in $(SYN_REDUCED)
#   make -j4 synth-units   every unit top, then one table of them all
#   make synth-table       the table of the runs already in $(BUILD)/syn
#   make synth-kept        the whole block with every unit top and BPU part
#                          kept as hierarchy, for the units' port delays
#
# Each run leaves its netlist, reports and log in $(BUILD)/syn/TOP.

include syn/synthesis.mk

SYN_DIR      := $(BUILD)/syn
SYN_RUN      := tools/synth_run.sh
SYN_TABLE    := tools/synth_table.py
SYN_THREADS  ?= 2
SYN_EFFORT   ?= medium
SYN_TIMEOUT  ?= 1800

export SYN_CELL_LIBS SYN_MACRO_LIBS SYN_LEFS SYN_WIRE_RC SYN_DONT_USE SYN_SDC SYN_THREADS
export SYN_MEMORY_MAX_BITS SYN_RESET SYN_EFFORT SYN_STAGES SYN_KEEP SYN_REGISTERS SYN_BOUNDARY

# One run a top
# A reduced top names its module (SYN_MODULE_TOP) and its parameters
# (SYN_PARAMETERS_TOP).
#   $(call lvf_synth_rules,TOP,TARGET)
define lvf_synth_rules
$(SYN_DIR)/$1/run.txt: SYN_SDC := $(call syn_sdc,$1)
$(SYN_DIR)/$1/run.txt: FORCE
	@SYN_MODULE=$(or $(SYN_MODULE_$1),$1) SYN_PARAMETERS="$(SYN_PARAMETERS_$1)" \
	  $(SYN_RUN) $1 $(SYN_DIR)/$1 $2 $(SYN_TIMEOUT) $(SYN_LISTS_$1)
.PHONY: $2
$2: $(SYN_DIR)/$1/run.txt
	@$(SYN_TABLE) --macros "$(SYN_MACROS)" $(SYN_DIR)/$1
endef

$(eval $(call lvf_synth_rules,lvf_top,synth))
$(foreach t,$(SYN_UNITS) $(SYN_PARTS) $(SYN_REDUCED),$(eval $(call lvf_synth_rules,$t,synth-$t)))

# The whole block with its units as hierarchy
$(SYN_DIR)/lvf_top_kept/run.txt: SYN_KEEP = $(SYN_UNITS) $(SYN_PARTS) $(filter-out $(SYN_REDUCED),$(PNR_OWN_TOPS))
$(SYN_DIR)/lvf_top_kept/run.txt: SYN_BOUNDARY := $(SYN_KEPT_BOUNDARY)
$(SYN_DIR)/lvf_top_kept/run.txt: FORCE
	@$(SYN_RUN) lvf_top $(SYN_DIR)/lvf_top_kept synth-kept $(SYN_TIMEOUT) $(SYN_LISTS_lvf_top)
.PHONY: synth-kept
synth-kept: $(SYN_DIR)/lvf_top_kept/run.txt
	@grep -q '^status	done' $< || { echo "synth-kept: synthesis did not finish"; exit 1; }
	@grep -E '^(cells|worst slack) ' $(SYN_DIR)/lvf_top_kept/results.txt | sed 's/^/synth-kept: /'
	@for f in $(SYN_DIR)/lvf_top_kept/boundary_*.txt; do \
	  test -s $$f || { echo "synth-kept: $$f is missing or empty"; exit 1; }; \
	  echo "synth-kept: $$(basename $$f .txt): $$(head -1 $$f)"; done

.PHONY: synth-units
synth-units: $(SYN_UNITS:%=$(SYN_DIR)/%/run.txt)
	@$(SYN_TABLE) --macros "$(SYN_MACROS)" --out $(SYN_DIR)/units.rst $(SYN_UNITS:%=$(SYN_DIR)/%)

.PHONY: synth-table
synth-table:
	@$(SYN_TABLE) --macros "$(SYN_MACROS)" --out $(SYN_DIR)/results.rst \
	  $(patsubst %/run.txt,%,$(wildcard $(addsuffix /run.txt,$(addprefix $(SYN_DIR)/,lvf_top $(SYN_UNITS)))))
