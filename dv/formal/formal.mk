# Formal proofs

FORMAL_TIMEOUT ?= 2100

# Register one proof unit: its .sby, file lists and tasks, and the lists
# added to the cover task only
#   $(call lvf_formal_unit,NAME,LISTS,TASKS,COVER_LISTS)
lvf_formal_unit = $(eval $(call lvf_formal_rules,$(strip $1),$(strip $2),$(strip $3),$(strip $4)))

# Flatten the lists beside the work folder, where the job's script reads
# them. abc hangs on a long TMPDIR, so the proofs take /tmp.
define lvf_formal_rules
FORMAL_RESULTS += $(foreach t,$3,$(BUILD)/formal/$1_$t/result)
$(foreach t,$3,$(eval $(call lvf_formal_job,$1,$t,$2 $(if $(filter cover,$t),$4))))
.PHONY: formal-$1
formal-$1: $(foreach t,$3,$(BUILD)/formal/$1_$t/result)
	@$(SUMMARY) "formal $1" $(KNOWN_ISSUES) $$^
endef

define lvf_formal_job
$(BUILD)/formal/$1_$2/result: FORCE
	@mkdir -p $$(@D)
	@TMPDIR=/tmp $(RUN_CHECK) formal-$1-$2 $$(@D) $(FORMAL_TIMEOUT) \
	  --flatten "$3" $$(@D)/files.f \
	  sby -f -d $$(@D)/work dv/formal/$1.sby $2
endef

FORMAL_RESULTS :=
FORMAL_BASE    := rtl/common/common.f $(MACRO_LIST)

$(call lvf_formal_unit,ftq,$(FORMAL_BASE) rtl/ftq/ftq.f rtl/chk/ftq_chk.f dv/formal/ftq_formal.f,prove cover,dv/formal/ftq_cover.f)
$(call lvf_formal_unit,ftq_progress,$(FORMAL_BASE) rtl/ftq/ftq.f rtl/chk/ftq_chk.f rtl/chk/ftq_progress_chk.f dv/formal/ftq_formal.f,prove cover,)
$(call lvf_formal_unit,ibuf,$(FORMAL_BASE) rtl/chk/ibuf_flow_chk.f dv/formal/ibuf_formal.f,prove cover,)
$(call lvf_formal_unit,mshr,$(FORMAL_BASE) rtl/chk/mshr_chk.f dv/formal/mshr_formal.f,prove cover,dv/formal/mshr_cover.f)
$(call lvf_formal_unit,rq,$(FORMAL_BASE) rtl/chk/rq_kill_chk.f dv/formal/rq_formal.f,prove cover,)

.PHONY: formal
formal: $(FORMAL_RESULTS)
	@$(SUMMARY) formal $(KNOWN_ISSUES) $^

RESULTS_formal := $(FORMAL_RESULTS)
