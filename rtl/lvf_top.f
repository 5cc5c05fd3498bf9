-f rtl/common/common.f
-f rtl/bpu/bpu.f
-f rtl/ftq/ftq.f
-f rtl/commit/commit.f
-f rtl/regs/regs.f
-f rtl/mem/mem.f
-f rtl/ifu/ifu.f
rtl/top/lvf_top.sv
