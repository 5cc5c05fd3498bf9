# FTQ unit tests

LVF_FTQ_TB_LISTS   := rtl/common/common.f rtl/ftq/ftq.f rtl/chk/ftq_chk.f dv/ftq/ftq_tb.f
LVF_FTQ8_TB_LISTS  := rtl/common/common.f rtl/ftq/ftq.f rtl/chk/ftq_chk.f dv/ftq/ftq_tb_8.f
LVF_FTQ4_TB_LISTS  := rtl/common/common.f rtl/ftq/ftq.f rtl/chk/ftq_chk.f dv/ftq/ftq_tb_4.f

$(call lvf_sim_test,ftq_random,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2 3,+test=ftq_random)
$(call lvf_sim_test,ftq_overrides,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_overrides)
$(call lvf_sim_test,ftq_older_override,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_older_override)
$(call lvf_sim_test,ftq_full_queue,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_full_queue)
$(call lvf_sim_test,ftq_priority,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_priority)
$(call lvf_sim_test,ftq_early_send,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_early_send)
$(call lvf_sim_test,ftq_commit_once,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_commit_once)
$(call lvf_sim_test,ftq_fused,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_fused)
$(call lvf_sim_test,ftq_pcr,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_pcr)
$(call lvf_sim_test,ftq_flush_empty,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_flush_empty)
$(call lvf_sim_test,ftq_noncanonical,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_noncanonical)
$(call lvf_sim_test,ftq_reset,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_reset)
$(call lvf_sim_test,ftq_random_init,$(LVF_FTQ_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_random_init @random-init=lvf_ftq)
$(call lvf_sim_test,ftq8_random,$(LVF_FTQ8_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_random)
$(call lvf_sim_test,ftq8_full_queue,$(LVF_FTQ8_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_full_queue)
$(call lvf_sim_test,ftq8_priority,$(LVF_FTQ8_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_priority)
$(call lvf_sim_test,ftq8_reset,$(LVF_FTQ8_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_reset)
$(call lvf_sim_test,ftq_override_writeback,$(LVF_FTQ4_TB_LISTS),lvf_ftq_tb,,1,+test=ftq_override_writeback)
$(call lvf_sim_test,ftq_head_unwritten,$(LVF_FTQ4_TB_LISTS),lvf_ftq_tb,,1 2,+test=ftq_head_unwritten)
