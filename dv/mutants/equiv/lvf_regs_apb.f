-f rtl/common/common.f
-f rtl/regs/regs.f
dv/mutants/equiv/lvf_regs_apb.sv
