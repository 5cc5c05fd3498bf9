rtl/chk/lvf_mshr_checker.sv
rtl/chk/lvf_mshr_bind.sv
