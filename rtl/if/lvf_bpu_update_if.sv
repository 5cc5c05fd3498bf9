// Commit unit to BPU training

interface lvf_bpu_update_if;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  logic          valid;
  logic          ready;
  vaddr_t        start_pc;
  bpu_snapshot_t snapshot;
  bpu_meta_t     meta;
  logic          old_hit;
  ftb_entry_t    old_entry;
  logic          ftb_write;
  ftb_entry_t    new_entry;
  logic [1:0]    br_valid;
  logic [1:0]    br_taken;
  logic          cfi_valid;
  logic          cfi_taken;
  offset_t       cfi_offset;
  cfi_kind_e     cfi_kind;
  logic          cfi_is_call;
  logic          cfi_is_ret;
  logic          cfi_is_rvc;
  vaddr_t        cfi_target;
  logic          mispredict;
  logic          false_hit;
  block_pred_t   pred;

  modport commit(
      output valid,
      input ready,
      output start_pc,
      output snapshot,
      output meta,
      output old_hit,
      output old_entry,
      output ftb_write,
      output new_entry,
      output br_valid,
      output br_taken,
      output cfi_valid,
      output cfi_taken,
      output cfi_offset,
      output cfi_kind,
      output cfi_is_call,
      output cfi_is_ret,
      output cfi_is_rvc,
      output cfi_target,
      output mispredict,
      output false_hit,
      output pred
  );

  modport bpu(
      input valid,
      output ready,
      input start_pc,
      input snapshot,
      input meta,
      input old_hit,
      input old_entry,
      input ftb_write,
      input new_entry,
      input br_valid,
      input br_taken,
      input cfi_valid,
      input cfi_taken,
      input cfi_offset,
      input cfi_kind,
      input cfi_is_call,
      input cfi_is_ret,
      input cfi_is_rvc,
      input cfi_target,
      input mispredict,
      input false_hit,
      input pred
  );

endinterface
