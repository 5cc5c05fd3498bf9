rtl/uop/lvf_uop_pkg.sv
rtl/uop/lvf_uop_state.sv
rtl/uop/lvf_uop_context.sv
rtl/uop/lvf_uop_lookup.sv
rtl/uop/lvf_uop_fill.sv
rtl/uop/lvf_uop_cache.sv
rtl/uop/lvf_uop_pack.sv
rtl/uop/lvf_uop_unpack.sv
