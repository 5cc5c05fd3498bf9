rtl/chk/lvf_tage_sc_checker.sv
rtl/chk/lvf_tage_sc_bind.sv
