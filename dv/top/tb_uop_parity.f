dv/top/lvf_tb_uop_parity.sv
