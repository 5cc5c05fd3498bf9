rtl/regs/lvf_regs.sv
