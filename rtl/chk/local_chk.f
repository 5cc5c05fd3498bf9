rtl/chk/lvf_local_checker.sv
rtl/chk/lvf_local_bind.sv
