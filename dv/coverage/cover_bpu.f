dv/coverage/lvf_cover_bpu.sv
dv/coverage/lvf_cover_bpu_bind.sv
