dv/ras/lvf_ras_tb.sv
