rtl/chk/lvf_bpu_checker.sv
rtl/chk/lvf_bpu_bind.sv
-f rtl/chk/tage_chk.f
-f rtl/chk/local_chk.f
rtl/chk/lvf_ras_checker.sv
rtl/chk/lvf_ittage_checker.sv
rtl/chk/lvf_ras_bind.sv
