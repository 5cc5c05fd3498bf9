rtl/common/lvf_pkg.sv
dv/gates/lvf_reset_x_tb.sv
