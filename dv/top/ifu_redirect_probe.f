dv/top/lvf_tb_ifu_redirect.sv
