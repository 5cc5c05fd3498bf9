rtl/common/lvf_pkg.sv
rtl/bpu/lvf_bpu_pkg.sv
rtl/if/lvf_bpu_ftq_if.sv
rtl/if/lvf_bpu_update_if.sv
rtl/if/lvf_fetch_mem_if.sv
rtl/if/lvf_ftq_commit_if.sv
rtl/if/lvf_ftq_ifu_if.sv
rtl/if/lvf_ifu_ibuf_if.sv
-f rtl/common/pieces.f
