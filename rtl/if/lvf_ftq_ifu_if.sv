// FTQ to IFU

interface lvf_ftq_ifu_if;

  import lvf_pkg::*;

  // Fetch request at ifu_ptr
  logic                     req_valid;
  logic                     req_ready;
  ftq_ptr_t                 req_ptr;
  vaddr_t                   req_start_pc;

  // Kills and the redirect-cycle fetch
  fetch_flush_t             flush;

  // Check-stage read of an entry's current prediction
  ftq_ptr_t                 chk_ptr;
  logic                     chk_written;
  logic                     chk_final;
  block_pred_t              chk_pred;
  vaddr_t                   chk_ras_top;

  // Check-stage writeback
  logic                     wb_valid;
  ftq_ptr_t                 wb_ptr;
  pd_block_t                wb_pd;
  logic [BLOCK_PARCELS-1:0] wb_op_valid;
  logic                     wb_redirect;
  ifu_redirect_e            wb_reason;
  offset_t                  wb_offset;
  logic                     wb_taken;
  vaddr_t                   wb_target;
  logic                     wb_false_hit;

  modport ftq(
      output req_valid,
      input req_ready,
      output req_ptr,
      output req_start_pc,
      output flush,
      input chk_ptr,
      output chk_written,
      output chk_final,
      output chk_pred,
      output chk_ras_top,
      input wb_valid,
      input wb_ptr,
      input wb_pd,
      input wb_op_valid,
      input wb_redirect,
      input wb_reason,
      input wb_offset,
      input wb_taken,
      input wb_target,
      input wb_false_hit
  );

  modport ifu(
      input req_valid,
      output req_ready,
      input req_ptr,
      input req_start_pc,
      input flush,
      output chk_ptr,
      input chk_written,
      input chk_final,
      input chk_pred,
      input chk_ras_top,
      output wb_valid,
      output wb_ptr,
      output wb_pd,
      output wb_op_valid,
      output wb_redirect,
      output wb_reason,
      output wb_offset,
      output wb_taken,
      output wb_target,
      output wb_false_hit
  );

endinterface
