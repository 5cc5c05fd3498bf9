rtl/chk/lvf_commit_checker.sv
rtl/chk/lvf_commit_bind.sv
