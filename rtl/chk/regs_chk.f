rtl/chk/lvf_regs_checker.sv
rtl/chk/lvf_regs_counters_checker.sv
rtl/chk/lvf_regs_bind.sv
