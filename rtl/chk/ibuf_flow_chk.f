rtl/chk/lvf_ibuf_flow_checker.sv
rtl/chk/lvf_ibuf_flow_bind.sv
