// Commit block decode

module lvf_commit_decode (
    input  lvf_commit_pkg::head_block_t    head,
    output lvf_commit_pkg::decoded_block_t decoded
);

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_commit_pkg::*;

  logic         [BLOCK_PARCELS-1:0] pair_jump;
  logic         [BLOCK_PARCELS-1:0] pair_call;
  logic         [BLOCK_PARCELS-1:0] pair_ret;
  logic         [BLOCK_PARCELS-1:0] inst_start;
  cfi_kind_e    [BLOCK_PARCELS-1:0] kind;
  logic         [BLOCK_PARCELS-1:0] is_call;
  logic         [BLOCK_PARCELS-1:0] is_ret;
  logic         [BLOCK_PARCELS-1:0] executed;
  logic         [BLOCK_PARCELS-1:0] jump_at;

  block_range_t                     range;
  end_cfi_t                         cfi;
  logic                             end_valid;
  offset_t                          end_offset;
  logic                             rebuild;

  logic                             jump_found;
  offset_t                          jump_offset;
  logic                             jal_known;
  logic                             jump_has_target;
  vaddr_t                           jump_target;
  ftb_slot_t                        jump_slot;
  ftb_entry_t                       rebuilt;
  ftb_entry_t                       base;

  // Move each fused jump to its own parcel, two after its auipc
  assign pair_jump = {head.pd.fused_jump[BLOCK_PARCELS-3:0], 2'b00};
  assign pair_call = {head.pd.is_call[BLOCK_PARCELS-3:0], 2'b00};
  assign pair_ret  = {head.pd.is_ret[BLOCK_PARCELS-3:0], 2'b00};

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      inst_start[p] = head.pd.op_start[p] | pair_jump[p];
      if (pair_jump[p]) begin
        kind[p]    = CFI_JALR;
        is_call[p] = head.pd.is_call[p] | pair_call[p];
        is_ret[p]  = head.pd.is_ret[p] | pair_ret[p];
      end else if (head.pd.fused_jump[p] || !inst_start[p]) begin
        kind[p]    = CFI_NONE;
        is_call[p] = 1'b0;
        is_ret[p]  = 1'b0;
      end else begin
        kind[p]    = head.pd.cfi_kind[p];
        is_call[p] = head.pd.is_call[p];
        is_ret[p]  = head.pd.is_ret[p];
      end
    end
  end

  // Find the block's end from the resolution, else from the prediction
  always_comb begin
    end_offset = head.resolved ? head.resolved_offset : head.pred.taken_offset;
    if (head.resolved) begin
      // A flush leaves no mispredict bit at its offset and keeps only the ops before it
      end_valid          = head.mispredict[head.resolved_offset];
      range.fall_through = {1'b0, head.resolved_offset};
    end else begin
      end_valid          = head.pred.taken;
      range.fall_through = head.pred.fall_through;
    end
    range.to_cfi = end_valid;
    range.last   = end_offset;
  end

  // Mark the executed parcels
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      executed[p] = in_range(offset_t'(p), range);
    end
  end

  // Describe the end cfi from the predecode results
  always_comb begin
    cfi.offset  = end_offset;
    cfi.kind    = kind[end_offset];
    cfi.is_rvc  = head.pd.is_rvc[end_offset];
    cfi.is_call = is_call[end_offset];
    cfi.is_ret  = is_ret[end_offset];
    cfi.fused   = pair_jump[end_offset];
    cfi.valid   = end_valid && (cfi.kind != CFI_NONE);
    cfi.taken   = head.resolved ? head.resolved_taken : 1'b1;
    cfi.target  = head.resolved ? head.resolved_target : head.pred.next_pc;
  end

  // Find the first executed jump
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      jump_at[p] = executed[p] && is_jump(kind[p]);
    end
  end

  // Take the lowest one
  always_comb begin
    jump_found  = 1'b0;
    jump_offset = '0;
    for (int p = BLOCK_PARCELS - 1; p >= 0; p--) begin
      if (jump_at[p]) begin
        jump_found  = 1'b1;
        jump_offset = offset_t'(p);
      end
    end
  end

  // Take a jal target from predecode and a jalr target from the taken end
  assign jal_known = (kind[jump_offset] == CFI_JAL) && head.pd.jal_valid &&
      (head.pd.jal_offset == jump_offset);

  always_comb begin
    if (jal_known) begin
      jump_has_target = 1'b1;
      jump_target     = head.pd.jal_target;
    end else begin
      jump_has_target = cfi.valid && cfi.taken && (cfi.offset == jump_offset);
      jump_target     = cfi.target;
    end
  end

  // Describe the jump slot
  always_comb begin
    jump_slot.valid        = jump_found && jump_has_target;
    jump_slot.offset       = jump_offset;
    jump_slot.is_rvc       = head.pd.is_rvc[jump_offset];
    jump_slot.kind         = kind[jump_offset];
    jump_slot.is_call      = is_call[jump_offset];
    jump_slot.is_ret       = is_ret[jump_offset];
    jump_slot.always_taken = 1'b0;
    jump_slot.target       = jump_target;
  end

  // Start a rebuild from the first jump alone
  always_comb begin
    rebuilt              = '0;
    rebuilt.slot[1]      = jump_slot.valid ? jump_slot : '0;
    rebuilt.fall_through = block_end_t'(BLOCK_PARCELS);
  end

  // Rebuild on a miss or a false hit, else update the predicted entry
  assign rebuild = !head.ftb_hit || head.false_hit;

  // Read a predicted fall-through of zero as a full block, as the FTB does
  always_comb begin
    base = rebuild ? rebuilt : head.ftb_entry;
    base.fall_through = nonempty_fall_through(base.fall_through);
  end

  // Assemble the decoded block
  always_comb begin
    decoded.snapshot        = head.snapshot;
    decoded.meta            = head.meta;
    decoded.pred            = head.pred;
    decoded.old_entry       = head.ftb_entry;
    decoded.mispredict      = |head.mispredict;
    decoded.build.old_hit   = head.ftb_hit;
    decoded.build.false_hit = head.false_hit;
    decoded.build.rebuild   = rebuild;
    decoded.build.cfi       = cfi;
    decoded.build.range     = range;
    decoded.build.base      = base;
    for (int k = 0; k < 2; k++) begin
      decoded.build.base_executed[k] = base.slot[k].valid && executed[base.slot[k].offset];
      decoded.build.base_at_cfi[k]   = base.slot[k].valid && (base.slot[k].offset == cfi.offset);
    end
  end

endmodule
