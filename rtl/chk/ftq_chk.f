rtl/chk/lvf_ftq_checker.sv
rtl/chk/lvf_ftq_control_checker.sv
rtl/chk/lvf_ftq_bind.sv
