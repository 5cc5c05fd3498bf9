rtl/ifu/lvf_ibuf.sv
dv/formal/lvf_ibuf_formal.sv
