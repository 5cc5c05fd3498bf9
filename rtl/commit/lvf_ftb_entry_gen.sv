// FTB entry build

module lvf_ftb_entry_gen (
    input  lvf_commit_pkg::build_input_t       block,
    output lvf_pkg::ftb_entry_t                new_entry,
    output logic                               ftb_write,
    output logic                         [1:0] br_valid,
    output logic                         [1:0] br_taken
);

  import lvf_pkg::*;
  import lvf_commit_pkg::*;

  // Candidates: the two base slots, then the taken end cfi
  localparam int unsigned ITEMS = 3;
  localparam int unsigned NEW_ITEM = 2;

  logic                             taken_cfi;
  logic      [      1:0]            same;
  logic      [      1:0]            clash;
  logic                             insert;

  ftb_slot_t [ITEMS-1:0]            item;
  logic      [ITEMS-1:0]            item_valid;
  logic      [ITEMS-1:0]            item_jump;
  logic      [ITEMS-1:0]            item_fresh;
  offset_t   [ITEMS-1:0]            item_start;
  logic      [ITEMS-1:0][ITEMS-1:0] earlier;
  logic      [ITEMS-1:0]            live;
  logic      [ITEMS-1:0][      1:0] rank;
  logic      [ITEMS-1:0]            to_slot0;
  logic      [ITEMS-1:0]            to_slot1;
  logic      [ITEMS-1:0]            evict;

  ftb_slot_t                        slot0;
  ftb_slot_t                        slot1;
  logic                             evicted;
  offset_t                          evicted_start;
  logic                             slot1_fresh_jump;

  // Match the end cfi against the base slots
  assign taken_cfi = block.cfi.valid && block.cfi.taken;

  // Drop a slot whose kind no longer matches the code, taken or not. A jump
  // slot over a branch that now resolves not taken would otherwise stay and
  // mispredict on every visit.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      same[k] = taken_cfi && block.base_at_cfi[k] &&
          (is_jump(block.base.slot[k].kind) == is_jump(block.cfi.kind));
      clash[k] = block.cfi.valid && block.base_at_cfi[k] &&
          (is_jump(block.base.slot[k].kind) != is_jump(block.cfi.kind));
    end
  end

  assign insert = taken_cfi && !(|same);

  // Update the base slots in place
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      item[k]       = block.base.slot[k];
      item_valid[k] = block.base.slot[k].valid && !clash[k];
      item_fresh[k] = same[k] || block.rebuild;
      if (same[k]) begin
        item[k].kind    = block.cfi.kind;
        item[k].is_rvc  = block.cfi.is_rvc;
        item[k].is_call = block.cfi.is_call;
        item[k].is_ret  = block.cfi.is_ret;
        if (!block.cfi.is_ret) begin
          item[k].target = block.cfi.target;
        end
      end else if (block.base_executed[k] && (block.base.slot[k].kind == CFI_BRANCH)) begin
        item[k].always_taken = 1'b0;
      end
    end

    // Make a new slot for the taken cfi
    item[NEW_ITEM].valid        = 1'b1;
    item[NEW_ITEM].offset       = block.cfi.offset;
    item[NEW_ITEM].is_rvc       = block.cfi.is_rvc;
    item[NEW_ITEM].kind         = block.cfi.kind;
    item[NEW_ITEM].is_call      = block.cfi.is_call;
    item[NEW_ITEM].is_ret       = block.cfi.is_ret;
    item[NEW_ITEM].always_taken = (block.cfi.kind == CFI_BRANCH);
    item[NEW_ITEM].target       = block.cfi.target;
    item_valid[NEW_ITEM]        = insert;
    item_fresh[NEW_ITEM]        = 1'b1;
  end

  // Find where each candidate starts, at the auipc for a fused jump. Only the
  // taken end can be a known pair, as a base slot is evicted only past the
  // taken end, where the block has no predecode. A pair at parcel 0 keeps the
  // jump's parcel, because a fall-through of 0 would read as a full block.
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      item_start[k] = block.base.slot[k].offset;
    end
    item_start[NEW_ITEM] = block.cfi.offset;
    if (block.cfi.fused && (block.cfi.offset > offset_t'(2))) begin
      item_start[NEW_ITEM] = block.cfi.offset - offset_t'(2);
    end
  end

  // Order the candidates by offset, the lower index first on a tie
  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      item_jump[i] = is_jump(item[i].kind);
      for (int j = 0; j < ITEMS; j++) begin
        if (j == i) begin
          earlier[i][j] = 1'b0;
        end else if (j < i) begin
          earlier[i][j] = item[j].offset <= item[i].offset;
        end else begin
          earlier[i][j] = item[j].offset < item[i].offset;
        end
      end
    end
  end

  // Drop candidates behind a jump, which always ends the block
  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      live[i] = item_valid[i];
      for (int j = 0; j < ITEMS; j++) begin
        if (item_valid[j] && item_jump[j] && earlier[i][j]) begin
          live[i] = 1'b0;
        end
      end
    end
  end

  // Rank the live candidates
  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      rank[i] = '0;
      for (int j = 0; j < ITEMS; j++) begin
        rank[i] = rank[i] + 2'(live[j] && earlier[i][j]);
      end
    end
  end

  // Keep the two earliest, with slot 0 for a conditional branch only
  always_comb begin
    for (int i = 0; i < ITEMS; i++) begin
      to_slot0[i] = live[i] && (rank[i] == 2'd0) && !item_jump[i];
      to_slot1[i] = live[i] && ((rank[i] == 2'd1) || ((rank[i] == 2'd0) && item_jump[i]));
      evict[i]    = live[i] && (rank[i] == 2'd2);
    end
  end

  always_comb begin
    slot0            = '0;
    slot1            = '0;
    evicted_start    = '0;
    slot1_fresh_jump = 1'b0;
    for (int i = 0; i < ITEMS; i++) begin
      if (to_slot0[i]) begin
        slot0 = ftb_slot_t'(slot0 | item[i]);
      end
      if (to_slot1[i]) begin
        slot1            = ftb_slot_t'(slot1 | item[i]);
        slot1_fresh_jump = slot1_fresh_jump | (item_fresh[i] && item_jump[i]);
      end
      if (evict[i]) begin
        evicted_start = evicted_start | item_start[i];
      end
    end
    evicted = |evict;
  end

  // Assemble the entry, leaving an unused slot as it was
  always_comb begin
    new_entry.slot[0] = (|to_slot0) ? slot0 : block.base.slot[0];
    new_entry.slot[1] = (|to_slot1) ? slot1 : block.base.slot[1];
    new_entry.slot[0].valid = |to_slot0;
    new_entry.slot[1].valid = |to_slot1;
    new_entry.valid = (|to_slot0) || (|to_slot1);
    if (evicted) begin
      new_entry.fall_through = {1'b0, evicted_start};
    end else if (slot1_fresh_jump) begin
      new_entry.fall_through = end_parcel(slot1.offset, slot1.is_rvc);
    end else begin
      new_entry.fall_through = block.base.fall_through;
    end
  end

  // Write a changed entry, a new one worth storing, or over a false hit
  assign ftb_write = block.rebuild ? (new_entry.valid || (block.false_hit && block.old_hit)) :
      (new_entry != block.base);

  // Report the branch slots that executed
  always_comb begin
    for (int k = 0; k < 2; k++) begin
      br_valid[k] = new_entry.slot[k].valid && (new_entry.slot[k].kind == CFI_BRANCH) &&
          in_range(new_entry.slot[k].offset, block.range);
      br_taken[k] = br_valid[k] && taken_cfi && (new_entry.slot[k].offset == block.cfi.offset);
    end
  end

endmodule
