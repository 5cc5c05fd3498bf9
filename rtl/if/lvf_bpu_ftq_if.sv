// BPU to FTQ

interface lvf_bpu_ftq_if;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  // s1 enqueue at bpu_ptr
  logic          enq_valid;
  logic          enq_ready;
  ftq_ptr_t      enq_ptr;
  block_pred_t   enq_pred;
  bpu_snapshot_t enq_snapshot;

  // s2 result for an enqueued entry
  logic          s2_valid;
  logic          s2_override;
  ftq_ptr_t      s2_ptr;
  block_pred_t   s2_pred;
  ftb_entry_t    s2_ftb_entry;

  // s3 result for an enqueued entry
  logic          s3_valid;
  logic          s3_override;
  ftq_ptr_t      s3_ptr;
  block_pred_t   s3_pred;
  ftb_entry_t    s3_ftb_entry;
  bpu_meta_t     s3_meta;

  // Redirects from the FTQ
  logic          kill;
  bpu_restart_t  restart;

  modport bpu(
      output enq_valid,
      input enq_ready,
      input enq_ptr,
      output enq_pred,
      output enq_snapshot,
      output s2_valid,
      output s2_override,
      output s2_ptr,
      output s2_pred,
      output s2_ftb_entry,
      output s3_valid,
      output s3_override,
      output s3_ptr,
      output s3_pred,
      output s3_ftb_entry,
      output s3_meta,
      input kill,
      input restart
  );

  modport ftq(
      input enq_valid,
      output enq_ready,
      output enq_ptr,
      input enq_pred,
      input enq_snapshot,
      input s2_valid,
      input s2_override,
      input s2_ptr,
      input s2_pred,
      input s2_ftb_entry,
      input s3_valid,
      input s3_override,
      input s3_ptr,
      input s3_pred,
      input s3_ftb_entry,
      input s3_meta,
      output kill,
      output restart
  );

endinterface
