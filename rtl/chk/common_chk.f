rtl/chk/lvf_fifo_checker.sv
rtl/chk/lvf_fifo_bind.sv
