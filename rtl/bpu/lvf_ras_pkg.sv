// Return stack definitions

package lvf_ras_pkg;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  localparam int unsigned RAS_ENTRIES = 32;
  localparam int unsigned RAS_IDX_W = 5;
  localparam int unsigned RAS_SLOT_W = RAS_IDX_W + 1;
  localparam int unsigned RAS_COUNT_W = RAS_IDX_W + 1;

  typedef logic [RAS_SLOT_W-1:0] ras_slot_t;
  typedef logic [RAS_IDX_W-1:0] ras_idx_t;

  // One speculative slot
  typedef struct packed {
    vaddr_t    addr;
    ras_slot_t nos;
    logic      nos_valid;
  } ras_entry_t;

  // Speculative pointers and top, as kept in each snapshot
  typedef struct packed {
    ras_idx_t  ssp;
    ras_slot_t tosr;
    logic      tosr_valid;
    ras_slot_t tosw;
    vaddr_t    top;
  } ras_state_t;

  // What one block does to the stack
  typedef struct packed {
    logic   push;
    logic   pop;
    vaddr_t addr;
  } ras_action_t;

  // The snapshot and the helpers below carry more than each user reads.
  // verilator lint_off UNUSEDSIGNAL

  function automatic ras_state_t ras_from_snapshot(bpu_snapshot_t snapshot);
    ras_state_t state;
    state.ssp        = snapshot.ras_ssp;
    state.tosr       = {snapshot.ras_tosr_wrap, snapshot.ras_tosr};
    state.tosr_valid = snapshot.ras_tosr_valid;
    state.tosw       = {snapshot.ras_tosw_wrap, snapshot.ras_tosw};
    state.top        = snapshot.ras_top;
    return state;
  endfunction

  // Fill the return stack fields of a snapshot
  function automatic bpu_snapshot_t ras_to_snapshot(bpu_snapshot_t snapshot, ras_state_t state);
    bpu_snapshot_t next;
    next                = snapshot;
    next.ras_ssp        = state.ssp;
    next.ras_sctr       = '0;
    next.ras_tosr       = state.tosr[RAS_IDX_W-1:0];
    next.ras_tosr_wrap  = state.tosr[RAS_IDX_W];
    next.ras_tosr_valid = state.tosr_valid;
    next.ras_tosw       = state.tosw[RAS_IDX_W-1:0];
    next.ras_tosw_wrap  = state.tosw[RAS_IDX_W];
    next.ras_top        = state.top;
    return next;
  endfunction

  // Return 1 when a slot holds a push that has not committed
  function automatic logic ras_live(ras_slot_t slot, logic valid, ras_slot_t bos, ras_slot_t tosw);
    return valid && (ras_slot_t'(slot - bos) < ras_slot_t'(tosw - bos));
  endfunction

  // Classify the taken jump of a block and form the address it pushes
  function automatic ras_action_t ras_block_action(block_pred_t pred, ftb_entry_t entry, vaddr_t pc,
                                                   line_next_t line_next);
    ras_action_t action;
    logic at_jump;
    block_end_t after;
    at_jump = pred.taken && entry.slot[1].valid && entry.slot[1].kind != CFI_BRANCH &&
        pred.taken_offset == entry.slot[1].offset;
    after = {1'b0, entry.slot[1].offset} + (entry.slot[1].is_rvc ? block_end_t'(1) :
                                                                   block_end_t'(2));
    action.push = at_jump && entry.slot[1].is_call;
    action.pop = at_jump && entry.slot[1].is_ret;
    action.addr = fall_through_pc(pc, line_next, after);
    return action;
  endfunction

  // A prediction with the next PC of another, to compare all but the target
  function automatic block_pred_t same_next_pc(block_pred_t pred, block_pred_t other);
    block_pred_t kept;
    kept = pred;
    kept.next_pc = other.next_pc;
    return kept;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
