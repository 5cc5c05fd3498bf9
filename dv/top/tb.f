dv/top/lvf_tb_pkg.sv
dv/top/lvf_tb_apb.sv
dv/top/lvf_tb_axi.sv
dv/top/lvf_tb_walker.sv
dv/top/lvf_tb_counters.sv
dv/top/lvf_tb_prefetch.sv
dv/top/lvf_tb_latency.sv
dv/top/lvf_tb_evict.sv
dv/top/lvf_tb_backend.sv
dv/top/lvf_tb_reach.sv
dv/top/lvf_tb_parity.sv
dv/top/lvf_tb_uop.sv
dv/top/lvf_tb_ras.sv
dv/top/lvf_tb_train.sv
dv/top/tb.sv
