+incdir+dv/tage
-f dv/common/tb_common.f
dv/tage/lvf_tage_tb_pkg.sv
dv/tage/lvf_tage_tb.sv
