dv/formal/lvf_mshr_cover.sv
dv/formal/lvf_mshr_cover_bind.sv
