dv/top/lvf_tb_fetch_hold.sv
