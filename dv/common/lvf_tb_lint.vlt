`verilator_config

// The test environment class is shared by the L2 and walker models, which count in it
lint_off -rule MULTIDRIVENPROC -file "*/dv/mem/lvf_mem_walker_model.sv" -match "*'env'*"

// The environment's cycle count is written by the testbench's clock process
lint_off -rule UNDRIVEN -file "*/dv/mem/lvf_mem_tb_pkg.sv" -match "*'cycle'*"

// A write to a new associative array entry is not a side effect
lint_off -rule SIDEEFFECT -file "*/dv/tage/lvf_local_harness.svh" -match "*seen_slot*"
