rtl/common/lvf_sram_1rw.sv
rtl/common/lvf_sram_1r1w.sv
rtl/common/lvf_plru.sv
rtl/common/lvf_fifo.sv
