// IFU check stage to instruction buffer

interface lvf_ifu_ibuf_if;

  import lvf_pkg::*;

  logic                          enq_valid;
  logic                          enq_ready;
  logic [IFU_OPS_MAX-1:0]        enq_mask;
  fe_op_t [IFU_OPS_MAX-1:0]      enq_ops;
  logic                          empty;
  logic                          dlv_hold;

  modport ifu(
      output enq_valid,
      input enq_ready,
      output enq_mask,
      output enq_ops,
      input empty,
      output dlv_hold
  );

  modport ibuf(
      input enq_valid,
      output enq_ready,
      input enq_mask,
      input enq_ops,
      output empty,
      input dlv_hold
  );

endinterface
