# TAGE-SC unit tests

LVF_TAGE_TB_LISTS := rtl/common/common.f rtl/bpu/bpu.f rtl/chk/bpu_chk.f dv/tage/tage_tb.f
LVF_TAGE_TB_C     := dv/tage/lvf_tage_ref.c

# Directed tests
$(call lvf_sim_test,tage_alloc,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_alloc)
$(call lvf_sim_test,tage_useful_reset,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_useful_reset)
$(call lvf_sim_test,tage_alt,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_alt)
$(call lvf_sim_test,tage_sc,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_sc)
$(call lvf_sim_test,tage_write_conflict,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_write_conflict)
$(call lvf_sim_test,tage_redirect,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_redirect)
$(call lvf_sim_test,tage_cfg,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_cfg)
$(call lvf_sim_test,tage_alias,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_alias)
$(call lvf_sim_test,tage_reset,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2,+test=tage_reset)

# Random traffic on fixed seeds
$(call lvf_sim_test,tage_random,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),1 2 3,+test=tage_random)
$(call lvf_sim_test,tage_random_init,$(LVF_TAGE_TB_LISTS),lvf_tage_tb,$(LVF_TAGE_TB_C),4 5,+test=tage_random_init @random-init=lvf_tage_sc)

# Local history unit: lvf_local against its reference model, and every
# correct-path lookup against the history the correct path gives
LVF_LOCAL_TB_LISTS := rtl/common/common.f rtl/bpu/bpu.f rtl/chk/local_chk.f dv/tage/local_tb.f
LVF_LOCAL_TB_C     := dv/tage/lvf_local_ref.c
$(call lvf_sim_test,local_random,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2 3,+test=local_random)
$(call lvf_sim_test,local_inflight,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_inflight)
$(call lvf_sim_test,local_full_queue,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_full_queue)
$(call lvf_sim_test,local_overrides,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_overrides)
$(call lvf_sim_test,local_slots,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_slots)
$(call lvf_sim_test,local_alias,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_alias)
$(call lvf_sim_test,local_cfg,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1,+test=local_cfg)
$(call lvf_sim_test,local_reset,$(LVF_LOCAL_TB_LISTS),lvf_local_tb,$(LVF_LOCAL_TB_C),1 2,+test=local_reset)
