rtl/chk/lvf_rq_kill_checker.sv
rtl/chk/lvf_rq_kill_bind.sv
