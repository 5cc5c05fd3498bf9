# Memory-side unit tests

LVF_MEM_TB_LISTS := rtl/common/common.f rtl/mem/mem.f rtl/chk/mem_chk.f rtl/chk/mshr_chk.f rtl/chk/rq_kill_chk.f dv/mem/mem_tb.f

$(call lvf_sim_test,mem_smoke,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1,+test=mem_smoke)
$(call lvf_sim_test,mem_hit_offsets,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_hit_offsets)
$(call lvf_sim_test,mem_miss_merge,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_miss_merge)
$(call lvf_sim_test,mem_random,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2 3 4,+test=mem_random)
$(call lvf_sim_test,mem_kill,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_kill)
$(call lvf_sim_test,mem_backpressure,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_backpressure)
$(call lvf_sim_test,mem_fence_i,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_fence_i)
$(call lvf_sim_test,mem_sfence,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_sfence)
$(call lvf_sim_test,mem_faults,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_faults)
$(call lvf_sim_test,mem_pmp,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_pmp)
$(call lvf_sim_test,mem_noncanonical,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1,+test=mem_noncanonical)
$(call lvf_sim_test,mem_itlb_modes,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_itlb_modes)
$(call lvf_sim_test,mem_fill_wait,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_fill_wait)
$(call lvf_sim_test,mem_reset,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_reset)
$(call lvf_sim_test,mem_random_init,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_random @random-init=lvf_fetch_mem)
$(call lvf_sim_test,mem_prefetch,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_prefetch)
$(call lvf_sim_test,mem_prefetch_walk,$(LVF_MEM_TB_LISTS),lvf_mem_tb,,1 2,+test=mem_prefetch_walk)
