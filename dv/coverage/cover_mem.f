dv/coverage/lvf_cover_mem.sv
dv/coverage/lvf_cover_mem_bind.sv
