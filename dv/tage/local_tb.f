+incdir+dv/tage
dv/tage/lvf_local_tb.sv
