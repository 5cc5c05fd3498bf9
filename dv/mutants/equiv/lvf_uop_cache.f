-f rtl/common/common.f
-f rtl/ifu/ifu.f
