dv/common/lvf_tb_runner.sv
dv/common/lvf_plru_harness.sv
dv/common/lvf_plru_tb.sv
