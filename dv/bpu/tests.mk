# BPU unit tests

LVF_BPU_TB_LISTS := rtl/common/common.f rtl/bpu/bpu.f rtl/chk/bpu_chk.f dv/bpu/bpu_tb.f

# Directed tests
$(call lvf_sim_test,bpu_loop,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_loop)
$(call lvf_sim_test,bpu_nlp_region,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_nlp_region)
$(call lvf_sim_test,bpu_ubtb_alias,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_ubtb_alias)
$(call lvf_sim_test,bpu_ubtb_far,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_ubtb_far)
$(call lvf_sim_test,bpu_override,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_override)
$(call lvf_sim_test,bpu_full_restore,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2,+test=bpu_full_restore)
$(call lvf_sim_test,bpu_wbuf_one_bank,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_wbuf_one_bank)
$(call lvf_sim_test,bpu_wbuf_both_banks,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_wbuf_both_banks)
$(call lvf_sim_test,bpu_reset,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2,+test=bpu_reset)
$(call lvf_sim_test,bpu_reset_transfer,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_reset_transfer)
$(call lvf_sim_test,bpu_ftb_repeat_miss,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_ftb_repeat_miss)
$(call lvf_sim_test,bpu_ftb_repeat_miss_far,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_ftb_repeat_miss_far)
$(call lvf_sim_test,bpu_local_off,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_local_off)

# Random traffic on fixed seeds
$(call lvf_sim_test,bpu_history,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2 3 4,+test=bpu_history)
$(call lvf_sim_test,bpu_random,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2 3,+test=bpu_random)
$(call lvf_sim_test,bpu_tage_on,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2 3,+test=bpu_tage_on)
$(call lvf_sim_test,bpu_tage_reset,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1 2,+test=bpu_tage_reset)
$(call lvf_sim_test,bpu_random_init,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,4 5,+test=bpu_random_init @random-init=lvf_bpu)

# Benchmark loop of the performance figures, at several placements
$(call lvf_sim_test,bpu_bench_aligned,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_aligned)
$(call lvf_sim_test,bpu_bench_cross,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_cross)
$(call lvf_sim_test,bpu_bench_offset,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_offset)
$(call lvf_sim_test,bpu_bench_scatter64k,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_scatter64k)
$(call lvf_sim_test,bpu_bench_scatter1m,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_scatter1m)
$(call lvf_sim_test,bpu_bench_pairs512k,$(LVF_BPU_TB_LISTS),lvf_bpu_tb,,1,+test=bpu_bench_pairs512k)
