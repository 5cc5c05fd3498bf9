dv/common/lvf_tb_runner.sv
dv/common/lvf_sram_1rw_harness.sv
dv/common/lvf_sram_1r1w_harness.sv
dv/common/lvf_sram_tb.sv
