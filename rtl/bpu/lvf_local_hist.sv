// Local history table

module lvf_local_hist
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 s2_block,
    input  vaddr_t                               s2_pc,
    input  offset_t     [1:0]                    s2_offset,
    input  logic        [1:0]                    s2_branch,
    input  logic        [1:0]                    s2_append,
    input  logic        [1:0]                    s2_bit,
    output logic        [1:0]                    s2_hit,
    output logic        [1:0][LOCAL_ENTRY_W-1:0] s2_entry,
    output logic        [1:0][LOCAL_INDEX_W-1:0] s2_index0,
    output logic        [1:0][LOCAL_INDEX_W-1:0] s2_index1,
    output local_ptrs_t                          s1_ptr,
    output logic                                 full,
    input  logic                                 s3_override,
    input  logic        [1:0]                    s3_append,
    input  logic        [1:0]                    s3_bit,
    input  logic                                 restart_valid,
    input  local_ptrs_t                          restart_ptr,
    input  vaddr_t      [1:0]                    restart_addr,
    input  logic        [1:0]                    restart_append,
    input  logic        [1:0]                    restart_bit,
    input  logic                                 train_valid,
    input  vaddr_t      [1:0]                    train_addr,
    input  logic        [1:0]                    train_want,
    input  local_ptrs_t                          train_ptr,
    input  logic        [1:0]                    useful_set,
    input  logic        [1:0][LOCAL_ENTRY_W-1:0] useful_entry,
    output logic        [1:0]                    alloc_valid,
    output logic        [1:0][LOCAL_ENTRY_W-1:0] alloc_entry
);

  typedef logic [LOCAL_TAG_W-1:0] local_tag_t;
  typedef logic [LOCAL_PTR_W-1:0] local_ptr_t;
  typedef logic [LOCAL_ENTRY_W-1:0] local_entry_t;
  typedef logic [LOCAL_ENTRIES-1:0] entry_mask_t;
  typedef logic [LOCAL_LEN-1:0] local_hist_t;
  typedef logic [LOCAL_INDEX_W-1:0] local_index_t;

  // Entries
  logic         [LOCAL_ENTRIES-1:0]                  valid_q;
  logic         [LOCAL_ENTRIES-1:0]                  useful_q;
  local_tag_t   [LOCAL_ENTRIES-1:0]                  tag_q;
  logic         [LOCAL_ENTRIES-1:0][LOCAL_BUF_W-1:0] buf_q;
  local_ptrs_t                                       spec_q;
  local_ptrs_t                                       commit_q;
  local_entry_t                                      victim_q;

  // Youngest outcomes of each entry, bit 0 the last appended
  local_hist_t  [LOCAL_ENTRIES-1:0]                  recent_q;
  logic                                              restored_q;
  local_hist_t  [LOCAL_ENTRIES-1:0]                  recent_next;
  local_hist_t  [LOCAL_ENTRIES-1:0]                  reread;
  local_ptrs_t                                       undone;
  local_index_t [LOCAL_ENTRIES-1:0]                  entry_index0;
  local_index_t [LOCAL_ENTRIES-1:0]                  entry_index1;

  // s3 copy of what the s2 block appended
  logic         [              1:0]                  s3_hit_q;
  logic         [              1:0]                  s3_appended_q;
  local_entry_t [              1:0]                  s3_entry_q;

  entry_mask_t  [              1:0]                  s2_match;
  logic         [              1:0]                  s2_carry;
  offset_t      [              1:0]                  s2_low;
  local_tag_t   [              1:0]                  s2_upper_tag;
  entry_mask_t  [              1:0]                  restart_match;
  entry_mask_t  [              1:0]                  train_match;
  logic         [              1:0]                  restart_hit;
  local_entry_t [              1:0]                  restart_entry;
  logic         [              1:0]                  train_hit;

  // Bits of the last restart, appended in the next cycle
  logic         [              1:0]                  pending_app_q;
  logic         [              1:0]                  pending_bit_q;
  local_entry_t [              1:0]                  pending_entry_q;
  logic                                              pending;

  // Update of this cycle
  local_ptrs_t                                       base;
  logic         [              1:0]                  write_app;
  logic         [              1:0]                  write_bit;
  local_entry_t [              1:0]                  write_entry;
  local_ptrs_t                                       spec_next;

  // Fold the low address bits into the tag
  // verilator lint_off UNUSEDSIGNAL
  function automatic local_tag_t local_tag(vaddr_t addr);
    return addr[14:1] ^ addr[28:15];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic [9:0] reverse(logic [9:0] value);
    logic [9:0] result;
    for (int unsigned i = 0; i < 10; i++) result[i] = value[9-i];
    return result;
  endfunction

  function automatic local_entry_t reverse_entry(local_entry_t value);
    local_entry_t result;
    for (int unsigned i = 0; i < LOCAL_ENTRY_W; i++) result[i] = value[LOCAL_ENTRY_W-1-i];
    return result;
  endfunction

  function automatic local_entry_t encode(entry_mask_t mask);
    local_entry_t entry;
    entry = '0;
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      if (mask[e]) entry = entry | LOCAL_ENTRY_W'(e);
    end
    return entry;
  endfunction

  // Add each slot's offset to the low PC bits, and fold the upper PC bits
  // into a tag for either carry out of them
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      {s2_carry[k], s2_low[k]} = {1'b0, s2_pc[OFFSET_W:1]} + {1'b0, s2_offset[k]};
    end
    for (int unsigned c = 0; c < 2; c++) begin
      vaddr_t upper;
      upper = s2_pc + VADDR_W'({c[0], {OFFSET_W{1'b0}}, 1'b0});
      upper[OFFSET_W:0] = '0;
      s2_upper_tag[c] = local_tag(upper);
    end
  end

  // Match the s2 slots for both carries and let the carry pick. The low bits
  // of a slot address only reach the low tag bits, so the two compares need
  // not wait for the add.
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
        logic [1:0] hit;
        for (int unsigned c = 0; c < 2; c++) begin
          hit[c] = valid_q[e] && (tag_q[e] ^ s2_upper_tag[c]) == local_tag_t'(s2_low[k]);
        end
        s2_match[k][e] = hit[s2_carry[k]];
      end
    end
  end

  // Match the restart and training addresses against the tags
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
        restart_match[k][e] = valid_q[e] && tag_q[e] == local_tag(restart_addr[k]);
        train_match[k][e]   = valid_q[e] && tag_q[e] == local_tag(train_addr[k]);
      end
      s2_hit[k]        = s2_branch[k] && |s2_match[k];
      s2_entry[k]      = encode(s2_match[k]);
      restart_hit[k]   = |restart_match[k];
      restart_entry[k] = encode(restart_match[k]);
      train_hit[k]     = |train_match[k];
    end
  end

  // Hash each entry's history and number into both pattern tables
  always_comb begin
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      local_hist_t  history;
      local_entry_t entry;
      history = recent_q[e];
      entry = LOCAL_ENTRY_W'(e);
      entry_index0[e] = history[9:0] ^ {4'b0, history[15:10]} ^ {entry, entry};
      entry_index1[e] = reverse(history[15:6]) ^ {history[5:0], 4'b0} ^
          {reverse_entry(entry), entry};
    end
  end

  // Select the rows of each slot's entry
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      s2_index0[k] = '0;
      s2_index1[k] = '0;
      for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
        if (s2_match[k][e]) begin
          s2_index0[k] = s2_index0[k] | entry_index0[e];
          s2_index1[k] = s2_index1[k] | entry_index1[e];
        end
      end
    end
  end

  assign pending = |pending_app_q;

  // Snapshot for the s1 block: the pointers after the appends of the s2
  // block or of the last restart
  always_comb begin
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      local_ptr_t count;
      count = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (pending ? pending_app_q[k] && pending_entry_q[k] == LOCAL_ENTRY_W'(e) :
            s2_block && s2_append[k] && s2_hit[k] && s2_entry[k] == LOCAL_ENTRY_W'(e)) begin
          count = count + local_ptr_t'(1);
        end
      end
      s1_ptr[e] = spec_q[e] + count;
    end
  end

  // Hold s1 while an entry has too many outcomes in flight
  always_comb begin
    full = 1'b0;
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      if (local_ptr_t'(spec_q[e] - commit_q[e]) >= local_ptr_t'(LOCAL_STALL)) full = 1'b1;
    end
  end

  // Read each buffer again where the s3 block's appends began
  always_comb begin
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      undone[e] = spec_q[e];
      for (int unsigned k = 0; k < 2; k++) begin
        if (s3_appended_q[k] && s3_entry_q[k] == LOCAL_ENTRY_W'(e)) begin
          undone[e] = undone[e] - local_ptr_t'(1);
        end
      end
      for (int unsigned i = 0; i < LOCAL_LEN; i++) begin
        reread[e][i] = buf_q[e][local_ptr_t'(undone[e]-local_ptr_t'(i+1))];
      end
    end
  end

  // Pick the update: a restart's pointers, else the s3 block again, else the
  // restart's bits a cycle late, else the s2 block. The restart's bits wait a
  // cycle to keep the address add and tag compare of the restart off the
  // buffer writes, and that cycle has no block in s2 or s3.
  always_comb begin
    base        = spec_q;
    write_app   = '0;
    write_bit   = '0;
    write_entry = '0;
    if (restart_valid) begin
      base = restart_ptr;
    end else if (s3_override) begin
      base = undone;
      for (int unsigned k = 0; k < 2; k++) begin
        write_app[k]   = s3_append[k] && s3_hit_q[k];
        write_bit[k]   = s3_bit[k];
        write_entry[k] = s3_entry_q[k];
      end
    end else if (pending) begin
      write_app   = pending_app_q;
      write_bit   = pending_bit_q;
      write_entry = pending_entry_q;
    end else if (s2_block) begin
      for (int unsigned k = 0; k < 2; k++) begin
        write_app[k]   = s2_append[k] && s2_hit[k];
        write_bit[k]   = s2_bit[k];
        write_entry[k] = s2_entry[k];
      end
    end
  end

  always_comb begin
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      local_ptr_t count;
      count = '0;
      for (int unsigned k = 0; k < 2; k++) begin
        if (write_app[k] && write_entry[k] == LOCAL_ENTRY_W'(e)) count = count + local_ptr_t'(1);
      end
      spec_next[e] = base[e] + count;
    end
  end

  // Shift the appends into the youngest outcomes. A restart leaves them stale
  // for the next cycle, which has no block in s2 and reads them again from the
  // buffer, as does an s3 override.
  always_comb begin
    for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
      local_hist_t recent;
      recent = (restored_q || s3_override) ? reread[e] : recent_q[e];
      for (int unsigned k = 0; k < 2; k++) begin
        if (write_app[k] && write_entry[k] == LOCAL_ENTRY_W'(e)) begin
          recent = {recent[LOCAL_LEN-2:0], write_bit[k]};
        end
      end
      recent_next[e] = recent;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_q   <= '0;
      restored_q <= 1'b0;
    end else begin
      recent_q   <= recent_next;
      restored_q <= restart_valid;
    end
  end

  // Append the bits and move the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      buf_q    <= '0;
      spec_q   <= '0;
      commit_q <= '0;
    end else begin
      for (int unsigned e = 0; e < LOCAL_ENTRIES; e++) begin
        logic first;
        first = write_app[0] && write_entry[0] == LOCAL_ENTRY_W'(e);
        if (first) buf_q[e][base[e]] <= write_bit[0];
        if (write_app[1] && write_entry[1] == LOCAL_ENTRY_W'(e)) begin
          buf_q[e][local_ptr_t'(base[e]+local_ptr_t'(first))] <= write_bit[1];
        end
      end
      spec_q <= spec_next;
      if (train_valid) commit_q <= train_ptr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_app_q   <= '0;
      pending_bit_q   <= '0;
      pending_entry_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        pending_app_q[k]   <= restart_valid && restart_append[k] && restart_hit[k];
        pending_bit_q[k]   <= restart_bit[k];
        pending_entry_q[k] <= restart_entry[k];
      end
    end
  end

  // Keep the s2 block's entries for a correction at s3
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_hit_q      <= '0;
      s3_appended_q <= '0;
      s3_entry_q    <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        s3_hit_q[k] <= s2_hit[k];
        s3_appended_q[k] <= s2_block && !s3_override && !restart_valid && !pending &&
            s2_append[k] && s2_hit[k];
        s3_entry_q[k] <= s2_entry[k];
      end
    end
  end

  // Allocate committed branches that no entry holds. Each attempt examines
  // the next entry in turn and takes it only when it is not useful, else it
  // clears its useful bit, so a branch that keeps its entry useful keeps it.
  logic         [1:0] attempt;
  local_entry_t [1:0] examined;

  always_comb begin
    attempt[0] = train_valid && train_want[0] && !train_hit[0];
    attempt[1] = train_valid && train_want[1] && !train_hit[1] &&
        !(attempt[0] && local_tag(train_addr[1]) == local_tag(train_addr[0]));
    examined[0] = victim_q;
    examined[1] = victim_q + LOCAL_ENTRY_W'(attempt[0]);
    for (int unsigned k = 0; k < 2; k++) begin
      alloc_valid[k] = attempt[k] && !useful_q[examined[k]];
      alloc_entry[k] = examined[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      tag_q    <= '0;
      useful_q <= '0;
      victim_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (attempt[k]) useful_q[examined[k]] <= 1'b0;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (useful_set[k]) useful_q[useful_entry[k]] <= 1'b1;
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (alloc_valid[k]) begin
          valid_q[alloc_entry[k]]  <= 1'b1;
          tag_q[alloc_entry[k]]    <= local_tag(train_addr[k]);
          useful_q[alloc_entry[k]] <= 1'b0;
        end
      end
      victim_q <= victim_q + LOCAL_ENTRY_W'(attempt[0]) + LOCAL_ENTRY_W'(attempt[1]);
    end
  end

endmodule
