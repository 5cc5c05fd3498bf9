rtl/chk/lvf_regs_checker.sv
rtl/chk/lvf_regs_bind.sv
