rtl/ftq/lvf_ftq_array.sv
rtl/ftq/lvf_ftq_target_queue.sv
rtl/ftq/lvf_ftq_predictor_queue.sv
rtl/ftq/lvf_ftq_commit_state.sv
rtl/ftq/lvf_ftq_entry_state.sv
rtl/ftq/lvf_ftq_control.sv
rtl/ftq/lvf_ftq_redirect.sv
rtl/ftq/lvf_ftq_send.sv
rtl/ftq/lvf_ftq.sv
