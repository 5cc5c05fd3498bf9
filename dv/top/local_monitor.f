+incdir+dv/tage
dv/top/lvf_tb_local.sv
