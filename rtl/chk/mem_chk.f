rtl/chk/lvf_mem_checker.sv
rtl/chk/lvf_mem_bind.sv
