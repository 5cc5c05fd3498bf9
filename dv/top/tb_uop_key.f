dv/top/lvf_tb_uop_key.sv
