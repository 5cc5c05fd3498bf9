// BPU checker

module lvf_bpu_checker
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             init_done,
    input logic                             kill,
    input logic                             restart_valid,
    input logic                             s0_fire,
    input logic                             s1_valid,
    input logic                             enq_valid,
    input logic                             enq_ready,
    input ftq_ptr_t                         enq_ptr,
    input vaddr_t                           enq_start_pc,
    input logic                             enq_taken,
    input block_end_t                       enq_fall_through,
    input bpu_snapshot_t                    enq_snapshot,
    input logic                             s2_valid,
    input logic                             s2_override,
    input ftq_ptr_t                         s2_ptr,
    input logic                             s2_taken,
    input block_end_t                       s2_fall_through,
    input logic                             s3_valid,
    input logic                             s3_override,
    input ftq_ptr_t                         s3_ptr,
    input logic                             s3_taken,
    input block_end_t                       s3_fall_through,
    input logic                             update_valid,
    input logic                             update_ready,
    input vaddr_t                           update_start_pc,
    input logic                             train_valid,
    input logic                             train_done,
    input vaddr_t                           train_start_pc,
    input logic                             ftb_push,
    input logic                             ftb_written,
    input logic          [   FTB_WAY_W-1:0] ftb_push_way,
    input logic                             ftb_push_valid,
    input logic          [   FTB_BANKS-1:0] ftb_wbuf_full,
    input logic                             ubtb_write_valid,
    input logic          [UBTB_ENTRIES-1:0] ubtb_valid,
    input logic          [  UBTB_TAG_W-1:0] ubtb_tags       [UBTB_ENTRIES]
);

  // The reset is synchronous, so each property takes the reset as sampled at
  // the edge rather than through a disable iff.

  logic enq_fire;
  assign enq_fire = enq_valid && enq_ready;

  // Tags of every FTB way as the writes will leave them
  localparam int unsigned FTB_SETS = FTB_BANKS * FTB_BANK_SETS;

  logic [FTB_TAG_W:0] ftb_shadow[FTB_SETS][FTB_WAYS];
  logic [FTB_SET_W-1:0] push_set;
  logic [FTB_TAG_W-1:0] push_tag;
  logic push_duplicate;

  assign push_set = ftb_set(train_start_pc);
  assign push_tag = ftb_tag(train_start_pc);

  // Find another valid way of the set that holds the pushed tag
  always_comb begin
    push_duplicate = 1'b0;
    for (int unsigned way = 0; way < FTB_WAYS; way++) begin
      if (FTB_WAY_W'(way) != ftb_push_way && ftb_shadow[push_set][way] == {1'b1, push_tag}) begin
        push_duplicate = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned set = 0; set < FTB_SETS; set++) begin
        for (int unsigned way = 0; way < FTB_WAYS; way++) begin
          ftb_shadow[set][way] <= '0;
        end
      end
    end else if (ftb_written) begin
      ftb_shadow[push_set][ftb_push_way] <= {ftb_push_valid, push_tag};
    end
  end

  // Find two valid uBTB entries with one tag
  logic ubtb_duplicate;

  always_comb begin
    ubtb_duplicate = 1'b0;
    for (int unsigned first = 0; first < UBTB_ENTRIES; first++) begin
      for (int unsigned second = first + 1; second < UBTB_ENTRIES; second++) begin
        if (ubtb_valid[first] && ubtb_valid[second] && ubtb_tags[first] == ubtb_tags[second]) begin
          ubtb_duplicate = 1'b1;
        end
      end
    end
  end

  // Check that every block predicted covers at least its first parcel
  a_enq_not_empty :
  assert property (@(posedge clk) rst_n && enq_valid |-> enq_taken || enq_fall_through != '0)
  else $error("lvf_bpu: empty block enqueued at %h", enq_start_pc);

  a_s2_not_empty :
  assert property (@(posedge clk) rst_n && s2_valid |-> s2_taken || s2_fall_through != '0)
  else $error("lvf_bpu: empty block from s2 for entry %0d", s2_ptr.idx);

  a_s3_not_empty :
  assert property (@(posedge clk) rst_n && s3_valid |-> s3_taken || s3_fall_through != '0)
  else $error("lvf_bpu: empty block from s3 for entry %0d", s3_ptr.idx);

  // Check that no FTB set gets a second way with the same tag
  a_ftb_tag_unique :
  assert property (@(posedge clk) rst_n && ftb_written && ftb_push_valid |-> !push_duplicate)
  else $error("lvf_bpu: FTB block %h written to a second way of its set", train_start_pc);

  // Check that the uBTB holds a tag at most once, as its AND-OR select needs
  a_ubtb_tag_unique :
  assert property (@(posedge clk) rst_n |-> !ubtb_duplicate)
  else $error("lvf_bpu: two uBTB entries hold one tag");

  a_ubtb_write_trained :
  assert property (@(posedge clk) rst_n && $past(rst_n) && ubtb_write_valid |-> $past(train_done))
  else $error("lvf_bpu: uBTB write without a training packet in the previous cycle");

  // Check the enqueue
  a_enq_not_killed :
  assert property (@(posedge clk) rst_n && kill |-> !enq_valid)
  else $error("lvf_bpu: enqueue while killed");

  a_enq_not_overridden :
  assert property (@(posedge clk) rst_n && (s2_override || s3_override) |-> !enq_valid)
  else $error("lvf_bpu: enqueue in an override cycle");

  a_enq_after_init :
  assert property (@(posedge clk) rst_n && enq_valid |-> init_done && s1_valid)
  else $error("lvf_bpu: enqueue without a block in s1");

  a_enq_once :
  assert property (@(posedge clk) rst_n && enq_fire |-> s0_fire)
  else $error("lvf_bpu: enqueued block left in s1");

  // A training write can change the prediction of a waiting block, never its
  // start or its snapshot
  a_s1_held :
  assert property (@(posedge clk) rst_n && s1_valid && !enq_fire && !kill && !s2_override &&
      !s3_override && !restart_valid ##1 rst_n |->
      s1_valid && $stable(
      enq_start_pc
  ) && $stable(
      enq_snapshot
  ))
  else $error("lvf_bpu: stalled s1 block changed");

  a_controls_known :
  assert property (@(posedge clk) rst_n |-> !$isunknown(
      {enq_valid, s2_valid, s2_override, s3_valid, s3_override, update_ready}
  ))
  else $error("lvf_bpu: control output unknown");

  // Check that s2 and s3 name enqueued entries
  a_s2_enqueued :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && s2_valid |-> $past(
      enq_fire
  ) && s2_ptr == $past(
      enq_ptr
  ))
  else $error("lvf_bpu: s2 result for an entry not enqueued in the previous cycle");

  a_s3_from_s2 :
  assert property (@(posedge clk) rst_n && $past(
      rst_n
  ) && s3_valid |-> $past(
      s2_valid && !kill
  ) && s3_ptr == $past(
      s2_ptr
  ))
  else $error("lvf_bpu: s3 result for an entry that did not pass s2");

  a_s2_override_valid :
  assert property (@(posedge clk) rst_n && s2_override |-> s2_valid && !s3_override)
  else $error("lvf_bpu: s2 override without a valid s2 block");

  a_s3_override_valid :
  assert property (@(posedge clk) rst_n && s3_override |-> s3_valid)
  else $error("lvf_bpu: s3 override without a valid s3 block");

  a_restart_after_kill :
  assert property (@(posedge clk) rst_n && $past(rst_n) && restart_valid |-> $past(kill))
  else $error("lvf_bpu: restart without a kill in the previous cycle");

  // Check that no update is dropped
  a_update_into_free_slot :
  assert property (@(posedge clk) rst_n && update_valid && update_ready |->
      !train_valid || train_done)
  else $error("lvf_bpu: update accepted over a pending one");

  a_update_taken :
  assert property (@(posedge clk) rst_n && update_valid && update_ready ##1 rst_n |->
      train_valid && train_start_pc == $past(
      update_start_pc
  ))
  else $error("lvf_bpu: accepted update lost");

  a_update_held :
  assert property (@(posedge clk) rst_n && train_valid && !train_done ##1 rst_n |->
      train_valid && $stable(
      train_start_pc
  ))
  else $error("lvf_bpu: pending update lost");

  a_update_ready :
  assert property (@(posedge clk) rst_n && init_done && !update_ready |->
      train_valid && !train_done)
  else $error("lvf_bpu: update refused while the buffers had room");

  // Check the write buffers
  a_written_asked :
  assert property (@(posedge clk) rst_n && ftb_written |-> ftb_push)
  else $error("lvf_bpu: FTB write without a training request");

  a_wbuf_no_overflow :
  assert property (@(posedge clk) rst_n && ftb_push |-> !ftb_wbuf_full[ftb_bank(train_start_pc)])
  else $error("lvf_bpu: FTB write buffer overflow");

endmodule
