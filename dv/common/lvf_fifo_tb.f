dv/common/lvf_tb_runner.sv
dv/common/lvf_fifo_harness.sv
dv/common/lvf_fifo_tb.sv
