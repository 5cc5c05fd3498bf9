# Return stack unit tests

LVF_RAS_TB_LISTS := rtl/common/common.f rtl/bpu/bpu.f dv/ras/ras_tb.f

# Random pushes, pops, overrides, restarts and commits against a stack model
$(call lvf_sim_test,ras_random,$(LVF_RAS_TB_LISTS),lvf_ras_tb,,1 2 3 4 5 6,+test=ras_random)

# Committed chains deeper than the stack
$(call lvf_sim_test,ras_deep,$(LVF_RAS_TB_LISTS),lvf_ras_tb,,1 2 3 4,+test=ras_deep)
