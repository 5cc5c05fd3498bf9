-f dv/coverage/cover_bpu.f
-f dv/coverage/cover_ftq.f
-f dv/coverage/cover_mem.f
-f dv/coverage/cover_ifu.f
dv/coverage/lvf_cover_top.sv
dv/coverage/lvf_cover_top_bind.sv
