rtl/regs/lvf_perf_pkg.sv
rtl/regs/lvf_regs_counters.sv
rtl/regs/lvf_regs.sv
