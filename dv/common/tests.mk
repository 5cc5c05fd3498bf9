# Common pieces

# Lint each piece alone, the RAM wrappers also on macros
$(call lvf_lint_build,fifo,rtl/common/pieces.f,lvf_fifo,rtl/chk/common_chk.f)
$(call lvf_lint_build,plru,rtl/common/pieces.f,lvf_plru,,WAYS=48)
$(call lvf_lint_build,sram_1rw,rtl/common/pieces.f,lvf_sram_1rw,,DEPTH=1024 WIDTH=70)
$(call lvf_lint_build,sram_1r1w,rtl/common/pieces.f,lvf_sram_1r1w,,DEPTH=100 WIDTH=70)

# Simulation tests
$(call lvf_sim_test,sram,rtl/common/common.f dv/common/lvf_sram_tb.f,lvf_sram_tb,,1 2,)
$(call lvf_sim_test,fifo,rtl/common/common.f rtl/chk/common_chk.f dv/common/lvf_fifo_tb.f,lvf_fifo_tb,,1 2 3,)
$(call lvf_sim_test,plru,rtl/common/common.f dv/common/lvf_plru_tb.f,lvf_plru_tb,dv/common/lvf_plru_ref.c,1 2,)
$(call lvf_sim_test,fifo_random_init,rtl/common/common.f rtl/chk/common_chk.f dv/common/lvf_fifo_tb.f,lvf_fifo_tb,,4 5,@random-init=lvf_fifo)
