+incdir+dv/common
dv/common/lvf_tb_common_pkg.sv
