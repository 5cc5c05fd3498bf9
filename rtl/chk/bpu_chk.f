rtl/chk/lvf_bpu_checker.sv
rtl/chk/lvf_bpu_bind.sv
rtl/chk/lvf_ras_checker.sv
rtl/chk/lvf_ittage_checker.sv
rtl/chk/lvf_ras_bind.sv
