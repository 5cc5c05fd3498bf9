dv/formal/lvf_ftq_formal.sv
