rtl/mem/lvf_mem_pkg.sv
rtl/mem/lvf_axi_read.sv
rtl/mem/lvf_icache_mshr.sv
dv/formal/lvf_mshr_formal.sv
