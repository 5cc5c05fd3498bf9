dv/top/lvf_tb_uop_fill.sv
