rtl/mem/lvf_mem_pkg.sv
rtl/mem/lvf_fetch_rq.sv
dv/formal/lvf_rq_formal.sv
