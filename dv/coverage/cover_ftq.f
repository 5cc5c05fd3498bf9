dv/coverage/lvf_cover_ftq.sv
dv/coverage/lvf_cover_ftq_bind.sv
