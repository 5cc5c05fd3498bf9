dv/coverage/lvf_cover_ifu.sv
dv/coverage/lvf_cover_uop.sv
dv/coverage/lvf_cover_request.sv
dv/coverage/lvf_cover_ifu_bind.sv
