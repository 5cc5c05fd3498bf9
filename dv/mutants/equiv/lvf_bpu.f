-f rtl/common/common.f
-f rtl/bpu/bpu.f
