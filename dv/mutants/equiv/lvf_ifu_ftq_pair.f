-f rtl/common/common.f
-f rtl/bpu/bpu.f
-f rtl/ftq/ftq.f
-f rtl/ifu/ifu.f
dv/mutants/equiv/lvf_ifu_ftq_pair.sv
