+incdir+dv/bpu
-f dv/common/tb_common.f
dv/bpu/lvf_bpu_tb_pkg.sv
dv/bpu/lvf_bpu_tb.sv
