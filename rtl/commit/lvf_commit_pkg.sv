// Commit unit definitions

package lvf_commit_pkg;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  // Stages between taking the head and the training port
  localparam int unsigned COMMIT_STAGES = 3;

  // Block taken from the FTQ head
  typedef struct packed {
    block_pred_t              pred;
    logic                     ftb_hit;
    ftb_entry_t               ftb_entry;
    bpu_meta_t                meta;
    bpu_snapshot_t            snapshot;
    pd_block_t                pd;
    logic                     false_hit;
    logic [BLOCK_PARCELS-1:0] mispredict;
    logic                     resolved;
    logic                     resolved_taken;
    offset_t                  resolved_offset;
    vaddr_t                   resolved_target;
  } head_block_t;

  // Control-flow instruction at the end of the block
  typedef struct packed {
    logic      valid;
    logic      taken;
    offset_t   offset;
    cfi_kind_e kind;
    logic      is_rvc;
    logic      is_call;
    logic      is_ret;
    logic      fused;
    vaddr_t    target;
  } end_cfi_t;

  // Parcels that executed: up to the end cfi, or before the fall-through
  typedef struct packed {
    logic       to_cfi;
    offset_t    last;
    block_end_t fall_through;
  } block_range_t;

  // What the entry build needs
  typedef struct packed {
    logic         old_hit;
    logic         false_hit;
    logic         rebuild;
    end_cfi_t     cfi;
    block_range_t range;
    ftb_entry_t   base;
    logic [1:0]   base_executed;
    logic [1:0]   base_at_cfi;
  } build_input_t;

  // Block after decode
  typedef struct packed {
    bpu_snapshot_t snapshot;
    bpu_meta_t     meta;
    block_pred_t   pred;
    ftb_entry_t    old_entry;
    logic          mispredict;
    build_input_t  build;
  } decoded_block_t;

  // Training packet, one field per port of the update interface
  typedef struct packed {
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
  } update_packet_t;

  function automatic logic is_jump(cfi_kind_e kind);
    return (kind == CFI_JAL) || (kind == CFI_JALR);
  endfunction

  // Return the parcel after an instruction
  function automatic block_end_t end_parcel(offset_t offset, logic is_rvc);
    return {1'b0, offset} + (is_rvc ? block_end_t'(1) : block_end_t'(2));
  endfunction

  function automatic logic in_range(offset_t offset, block_range_t range);
    return range.to_cfi ? (offset <= range.last) : ({1'b0, offset} < range.fall_through);
  endfunction

endpackage
