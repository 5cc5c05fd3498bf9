dv/formal/lvf_ftq_cover.sv
dv/formal/lvf_ftq_cover_bind.sv
