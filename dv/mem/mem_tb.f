-f dv/common/tb_common.f
dv/mem/lvf_mem_tb_pkg.sv
dv/mem/lvf_mem_l2_model.sv
dv/mem/lvf_mem_walker_model.sv
dv/mem/lvf_mem_tb.sv
+incdir+dv/mem
