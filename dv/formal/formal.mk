# Formal proofs

FORMAL_FTQ_SBY     := dv/formal/ftq.sby
FORMAL_FTQ_LISTS   := rtl/common/common.f $(MACRO_LIST) rtl/ftq/ftq.f rtl/chk/ftq_chk.f dv/formal/ftq_formal.f
FORMAL_FTQ_TASKS   := prove cover
FORMAL_TIMEOUT     ?= 2100

FORMAL_RESULTS := $(foreach t,$(FORMAL_FTQ_TASKS),$(BUILD)/formal/ftq_$t/result)

# Flatten the lists beside the work folder, where the job's script reads
# them. abc hangs on a long TMPDIR, so the proofs take /tmp.
$(BUILD)/formal/ftq_prove/result: FORMAL_EXTRA_LISTS :=
$(BUILD)/formal/ftq_cover/result: FORMAL_EXTRA_LISTS := dv/formal/ftq_cover.f

$(BUILD)/formal/ftq_%/result: FORCE
	@mkdir -p $(@D)
	@TMPDIR=/tmp $(RUN_CHECK) formal-ftq-$* $(@D) $(FORMAL_TIMEOUT) \
	  --flatten "$(FORMAL_FTQ_LISTS) $(FORMAL_EXTRA_LISTS)" $(@D)/files.f \
	  sby -f -d $(@D)/work $(FORMAL_FTQ_SBY) $*

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@$(SUMMARY) formal $(KNOWN_ISSUES) $^

RESULTS_formal := $(FORMAL_RESULTS)
