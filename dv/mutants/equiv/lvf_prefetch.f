-f rtl/common/common.f
-f rtl/mem/mem.f
