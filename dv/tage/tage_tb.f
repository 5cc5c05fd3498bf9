+incdir+dv/tage
dv/tage/lvf_tage_tb_pkg.sv
dv/tage/lvf_tage_tb.sv
