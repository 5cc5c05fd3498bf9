rtl/mem/lvf_mem_pkg.sv
rtl/mem/lvf_pmp.sv
rtl/mem/lvf_itlb.sv
rtl/mem/lvf_axi_read.sv
rtl/mem/lvf_icache_mshr.sv
rtl/mem/lvf_icache.sv
rtl/mem/lvf_fetch_rq.sv
rtl/mem/lvf_prefetch.sv
rtl/mem/lvf_fetch_mem.sv
