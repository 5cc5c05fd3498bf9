rtl/ifu/lvf_ifu_pkg.sv
-f rtl/uop/uop.f
rtl/ifu/lvf_rvc_expand.sv
rtl/ifu/lvf_predecode.sv
rtl/ifu/lvf_fusion.sv
rtl/ifu/lvf_ifu_decode.sv
rtl/ifu/lvf_ifu_check.sv
rtl/ifu/lvf_ifu_enqueue.sv
rtl/ifu/lvf_ifu_request.sv
rtl/ifu/lvf_fetch_merge.sv
rtl/ifu/lvf_ifu.sv
rtl/ifu/lvf_ibuf.sv
