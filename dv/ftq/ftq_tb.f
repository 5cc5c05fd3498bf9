-f dv/common/tb_common.f
dv/ftq/lvf_ftq_tb_pkg.sv
dv/ftq/lvf_ftq_tb.sv
+incdir+dv/ftq
