// FTQ to commit unit

interface lvf_ftq_commit_if;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  // Entry at commit_ptr, once every valid offset has committed
  logic                     head_valid;
  ftq_ptr_t                 head_ptr;
  logic                     head_has_ops;
  block_pred_t              head_pred;
  logic                     head_ftb_hit;
  ftb_entry_t               head_ftb_entry;
  bpu_meta_t                head_meta;
  bpu_snapshot_t            head_snapshot;
  pd_block_t                head_pd;
  logic                     head_false_hit;
  logic [BLOCK_PARCELS-1:0] head_mispredict;
  logic                     head_resolved;
  logic                     head_resolved_taken;
  offset_t                  head_resolved_offset;
  vaddr_t                   head_resolved_target;

  // Commit unit takes the entry and commit_ptr advances
  logic                     head_consume;

  modport ftq(
      output head_valid,
      output head_ptr,
      output head_has_ops,
      output head_pred,
      output head_ftb_hit,
      output head_ftb_entry,
      output head_meta,
      output head_snapshot,
      output head_pd,
      output head_false_hit,
      output head_mispredict,
      output head_resolved,
      output head_resolved_taken,
      output head_resolved_offset,
      output head_resolved_target,
      input head_consume
  );

  modport commit(
      input head_valid,
      input head_ptr,
      input head_has_ops,
      input head_pred,
      input head_ftb_hit,
      input head_ftb_entry,
      input head_meta,
      input head_snapshot,
      input head_pd,
      input head_false_hit,
      input head_mispredict,
      input head_resolved,
      input head_resolved_taken,
      input head_resolved_offset,
      input head_resolved_target,
      output head_consume
  );

endinterface
