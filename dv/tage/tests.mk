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
