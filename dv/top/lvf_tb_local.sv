// Local history unit in the top level, against its reference model

package lvf_tb_local_pkg;
  int monitors = 0;
endpackage

module lvf_tb_local
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   cfg_local,
    input logic                   cfg_hist,
    input logic                   s2_block,
    input vaddr_t                 s2_pc,
    input logic                   s2_ftb_hit,
    input ftb_entry_t             s2_entry,
    input logic       [      1:0] s2_dir,
    input logic       [    191:0] s1_ptr,
    input logic                   full,
    input logic       [      1:0] s3_tsc_taken,
    input logic                   s3_override,
    input logic       [      1:0] s3_taken,
    input logic       [     67:0] s3_meta,
    input logic                   restart_valid,
    input logic       [    191:0] restart_ptr,
    input vaddr_t                 restart_start_pc,
    input logic       [      1:0] restart_slot_valid,
    input logic       [1:0] [3:0] restart_slot_offset,
    input logic                   restart_cfi_valid,
    input logic       [      3:0] restart_cfi_offset,
    input logic                   restart_cfi_taken,
    input cfi_kind_e              restart_cfi_kind,
    input vaddr_t                 restart_cfi_pc,
    input logic                   train_valid,
    input vaddr_t                 train_pc,
    input logic       [1:0] [3:0] train_offset,
    input logic       [      1:0] train_br_valid,
    input logic       [      1:0] train_br_taken,
    input logic       [    191:0] train_ptr,
    input logic       [     67:0] train_meta
);

  localparam int ErrorsShown = 10;

  `include "lvf_local_ref.svh"

  // Lookups by block start and snapshot, and the meta each one gave
  bit          looked_up[string];
  bit          meta_given[string];
  string       s3_key;
  bit          s3_pending;
  logic [191:0] s1_ptr_before;

  longint      cycles_compared = 0;
  longint      restarts = 0;
  longint      packets = 0;
  int          mismatches = 0;

  // Branch offsets each block start has shown in slot 1, and those of them
  // later found in slot 0
  string       reach = "";
  logic [15:0] slot1_branches[longint];
  logic [15:0] moved_branches[longint];
  longint      lookups_moved = 0;
  longint      restarts_moved = 0;
  longint      restarts_slot1_first = 0;
  longint      restarts_branch_ahead = 0;

  function automatic void mismatch(string text);
    mismatches++;
    if (mismatches <= ErrorsShown) $error("local: %s", text);
  endfunction

  function automatic logic [15:0] pack_slots(ftb_entry_t entry);
    logic [15:0] packed_slots;
    for (int k = 0; k < 2; k++)
      packed_slots[8*k+:8] = {
        entry.slot[k].always_taken,
        entry.slot[k].kind == CFI_BRANCH ? 2'd0 : 2'd1,
        4'(entry.slot[k].offset),
        entry.slot[k].valid
      };
    return packed_slots;
  endfunction

  function automatic logic [15:0] pack_restart_slots();
    logic [15:0] packed_slots;
    for (int k = 0; k < 2; k++) packed_slots[8*k+:8] = {3'b0, restart_slot_offset[k], restart_slot_valid[k]};
    return packed_slots;
  endfunction

  function automatic string key_of(vaddr_t pc, logic [191:0] ptr);
    return $sformatf("%h_%h", pc, ptr);
  endfunction

  initial begin
    lvf_local_ref_power_up();
    lvf_tb_local_pkg::monitors++;
    void'($value$plusargs("local_reach=%s", reach));
    if (reach != "" && reach != "moved" && reach != "slot1") $error("local: unknown +local_reach=%s", reach);
  end

  // Note branches that move from slot 1 into slot 0 of their block's entry
  task automatic follow_slots();
    longint pc = longint'(s2_pc);
    if (!s2_ftb_hit) return;
    if (s2_entry.slot[0].valid && s2_entry.slot[0].kind == CFI_BRANCH && slot1_branches.exists(pc) &&
        slot1_branches[pc][s2_entry.slot[0].offset]) begin
      if (!moved_branches.exists(pc)) moved_branches[pc] = '0;
      moved_branches[pc][s2_entry.slot[0].offset] = 1'b1;
      lookups_moved++;
    end
    if (s2_entry.slot[1].valid && s2_entry.slot[1].kind == CFI_BRANCH) begin
      if (!slot1_branches.exists(pc)) slot1_branches[pc] = '0;
      slot1_branches[pc][s2_entry.slot[1].offset] = 1'b1;
    end
  endtask

  // Count restarts by where their bits come from
  task automatic count_restart_shape();
    longint pc = longint'(restart_start_pc);
    bit below0 = restart_slot_valid[0] && restart_slot_offset[0] < restart_cfi_offset;
    bit below1 = restart_slot_valid[1] && restart_slot_offset[1] < restart_cfi_offset;
    if (restart_slot_valid[0] && moved_branches.exists(pc) && moved_branches[pc][restart_slot_offset[0]])
      restarts_moved++;
    if (below1 && !below0) restarts_slot1_first++;
    if (restart_cfi_valid && restart_cfi_kind == CFI_BRANCH && restart_slot_valid[0] &&
        restart_slot_offset[0] > restart_cfi_offset)
      restarts_branch_ahead++;
  endtask

  always @(posedge clk) begin
    bit     [191:0] exp_s1_ptr;
    int             exp_full;
    int             exp_s3_valid;
    int             exp_s3_taken;
    bit     [ 67:0] exp_s3_meta;

    lvf_local_ref_cycle(int'(rst_n), int'(cfg_local), int'(cfg_hist), int'(s2_block), longint'(s2_pc), int'(s2_ftb_hit), pack_slots(s2_entry),
                        int'(s2_dir), int'(s3_tsc_taken), int'(s3_override), int'(restart_valid), restart_ptr,
                        longint'(restart_start_pc), pack_restart_slots(), int'(restart_cfi_valid),
                        int'(restart_cfi_offset), int'(restart_cfi_taken), restart_cfi_kind == CFI_BRANCH ? 0 : 1,
                        longint'(restart_cfi_pc), int'(train_valid), longint'(train_pc),
                        int'({train_offset[1], train_offset[0]}), int'(train_br_valid), int'(train_br_taken),
                        train_ptr, train_meta, exp_s1_ptr, exp_full, exp_s3_valid, exp_s3_taken,
                        exp_s3_meta);
    if (lvf_local_ref_errors() != 0) begin
      mismatch($sformatf("the BPU broke a rule of the unit: %s", lvf_local_ref_message()));
      lvf_local_ref_power_up();
    end

    if (!rst_n) begin
      looked_up.delete();
      meta_given.delete();
      s3_pending = 1'b0;
    end else begin
      // Outputs against the model
      cycles_compared++;
      if (full !== 1'(exp_full)) mismatch($sformatf("full %b, expected %0d", full, exp_full));
      if (!restart_valid && !s3_override && s1_ptr !== exp_s1_ptr)
        mismatch($sformatf("s1_ptr %h, expected %h", s1_ptr, exp_s1_ptr));
      if (exp_s3_valid != 0 && (s3_taken !== 2'(exp_s3_taken) || s3_meta !== exp_s3_meta))
        mismatch($sformatf("s3 taken %b meta %h, expected %b %h", s3_taken, s3_meta, 2'(exp_s3_taken),
                           exp_s3_meta));

      // The meta of the block that was in s2 last cycle
      if (s3_pending) meta_given[{s3_key, "_", $sformatf("%h", s3_meta)}] = 1'b1;
      s3_pending = 1'b0;

      // A block in s2 was enqueued last cycle with that cycle's s1_ptr
      if (s2_block) begin
        follow_slots();
        s3_key = key_of(s2_pc, s1_ptr_before);
        looked_up[s3_key] = 1'b1;
        s3_pending = 1'b1;
      end

      // A restart names a block that was looked up, with its snapshot
      if (restart_valid) begin
        restarts++;
        count_restart_shape();
        if (!looked_up.exists(key_of(restart_start_pc, restart_ptr)))
          mismatch($sformatf("restart at %h with a snapshot that no lookup of that block had", restart_start_pc));
      end

      // A packet returns the snapshot and meta of one lookup of its block
      if (train_valid) begin
        string key;
        packets++;
        key = key_of(train_pc, train_ptr);
        if (!looked_up.exists(key))
          mismatch($sformatf("packet for %h with a snapshot that no lookup of that block had", train_pc));
        else if (!meta_given.exists({key, "_", $sformatf("%h", train_meta)}))
          mismatch($sformatf("packet for %h with meta %h, which no lookup of that block gave", train_pc, train_meta));
      end
    end
    s1_ptr_before = s1_ptr;
  end

  final begin
    $display("local: %0d cycles compared with the model, %0d restarts and %0d packets matched to lookups, %0d mismatches",
             cycles_compared, restarts, packets, mismatches);
    if (packets == 0 || restarts == 0) $error("local: no packet or no restart was seen, so the checks did not run");
    $display("local: lookups with a slot 0 branch that was in slot 1 %0d, restarts of such an entry %0d",
             lookups_moved, restarts_moved);
    $display("local: restarts with a bit of slot 1 alone ahead of the cfi %0d, with the cfi branch ahead of slot 0 %0d",
             restarts_slot1_first, restarts_branch_ahead);
    if (reach == "moved" && restarts_moved == 0)
      $error("local: no restart of a block whose slot 0 branch was in slot 1 before");
    if (reach == "slot1" && restarts_slot1_first == 0)
      $error("local: no restart whose first bit came from slot 1");
  end

endmodule

// Fail when the bind found no lvf_local, so that the checks never ran
module lvf_tb_local_present;
  final if (lvf_tb_local_pkg::monitors != 1) $error("local: %0d local history monitors bound, expected 1", lvf_tb_local_pkg::monitors);
endmodule

bind lvf_local lvf_tb_local u_tb_local (.*);
bind tb lvf_tb_local_present u_tb_local_present ();
