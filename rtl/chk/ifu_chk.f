rtl/chk/lvf_ifu_checker.sv
rtl/chk/lvf_ifu_request_checker.sv
rtl/chk/lvf_ibuf_checker.sv
rtl/chk/lvf_uop_checker.sv
rtl/chk/lvf_ifu_bind.sv
rtl/chk/lvf_uop_bind.sv
