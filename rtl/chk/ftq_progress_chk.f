rtl/chk/lvf_ftq_progress_checker.sv
rtl/chk/lvf_ftq_progress_bind.sv
