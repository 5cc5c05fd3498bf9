// Return stack checker

module lvf_ras_checker
  import lvf_pkg::*;
  import lvf_ras_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input ras_state_t                   state,
    input ras_slot_t                    bos,
    input logic                         slot_write,
    input ras_slot_t                    slot_write_slot,
    input logic                         full,
    input logic                         enq_fire,
    input logic                         s2_block,
    input ras_state_t                   s1_state,
    input logic                         commit_valid,
    input logic                         commit_push,
    input logic                         commit_pop,
    input logic       [RAS_COUNT_W-1:0] commit_count,
    input vaddr_t                       commit_top
);

  // Check that at most 32 slots are live and that bos moves forward with committed blocks only
  a_live_bound :
  assert property (@(posedge clk) rst_n |->
      ras_slot_t'(state.tosw - bos) <= ras_slot_t'(RAS_ENTRIES))
  else $error("lvf_ras: more than %0d live slots", RAS_ENTRIES);

  a_bos_by_commit :
  assert property (@(posedge clk) rst_n && $past(rst_n) && !$past(commit_valid) |-> $stable(bos))
  else $error("lvf_ras: bos moved without a committed block");

  a_bos_forward :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) |-> ras_slot_t'(bos - $past(
      bos
  )) <= ras_slot_t'(RAS_ENTRIES))
  else $error("lvf_ras: bos moved backward from %0d to %0d", $past(bos), bos);

  // Check that a push never lands on a live slot
  a_push_free_slot :
  assert property (@(posedge clk) rst_n && slot_write |->
      ras_slot_t'(slot_write_slot - bos) < ras_slot_t'(RAS_ENTRIES))
  else $error("lvf_ras: push to slot %0d overwrites a live slot (bos %0d)", slot_write_slot, bos);

  // Check the stall for a free slot
  a_full_holds_s1 :
  assert property (@(posedge clk) rst_n && full |-> !enq_fire)
  else $error("lvf_ras: block enqueued with no free slot");

  // Check that the state at s2 is the snapshot written for the block
  a_snapshot_at_s2 :
  assert property (@(posedge clk) rst_n && $past(rst_n) && s2_block |-> state == $past(s1_state))
  else $error("lvf_ras: state at s2 differs from the block's snapshot");

  // Check the committed count
  a_count_bound :
  assert property (@(posedge clk) rst_n |-> commit_count <= RAS_COUNT_W'(RAS_ENTRIES))
  else $error("lvf_ras: committed count %0d", commit_count);

  a_count_step :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && !$past(
      commit_push || commit_pop
  ) |-> $stable(
      commit_count
  ))
  else $error("lvf_ras: committed count moved without a committed block");

  a_commit_top_known :
  assert property (@(posedge clk) rst_n && commit_count != '0 |-> !$isunknown(commit_top))
  else $error("lvf_ras: committed top unknown");

  a_top_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(state))
  else $error("lvf_ras: speculative state unknown");

endmodule
