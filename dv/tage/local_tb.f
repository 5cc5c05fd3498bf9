+incdir+dv/tage
-f dv/common/tb_common.f
dv/tage/lvf_local_tb.sv
