+incdir+dv/bpu
dv/bpu/lvf_bpu_tb_pkg.sv
dv/bpu/lvf_bpu_tb.sv
