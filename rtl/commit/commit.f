rtl/commit/lvf_commit_pkg.sv
rtl/commit/lvf_commit_decode.sv
rtl/commit/lvf_ftb_entry_gen.sv
rtl/commit/lvf_commit.sv
