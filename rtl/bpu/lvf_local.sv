// Local history direction predictor

module lvf_local
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic              clk,
    input  logic              rst_n,
    input  logic              cfg_local,
    input  logic              cfg_hist,
    input  logic              s2_block,
    input  vaddr_t            s2_pc,
    input  logic              s2_ftb_hit,
    input  ftb_entry_t        s2_entry,
    input  logic        [1:0] s2_dir,
    output local_ptrs_t       s1_ptr,
    output logic              full,
    input  logic        [1:0] s3_tsc_taken,
    input  logic              s3_override,
    output logic        [1:0] s3_taken,
    output local_meta_t       s3_meta,
    input  logic              restart_valid,
    input  local_ptrs_t       restart_ptr,
    input  vaddr_t            restart_start_pc,
    input  logic        [1:0] restart_slot_valid,
    input  offset_t     [1:0] restart_slot_offset,
    input  logic              restart_cfi_valid,
    input  logic              restart_cfi_taken,
    input  cfi_kind_e         restart_cfi_kind,
    input  offset_t           restart_cfi_offset,
    input  vaddr_t            restart_cfi_pc,
    input  logic              train_valid,
    input  vaddr_t            train_pc,
    input  offset_t     [1:0] train_offset,
    input  logic        [1:0] train_br_valid,
    input  logic        [1:0] train_br_taken,
    input  local_ptrs_t       train_ptr,
    input  local_meta_t       train_meta
);

  typedef logic signed [LOCAL_CTR_W-1:0] local_ctr_t;
  typedef logic signed [LOCAL_CHOICE_W-1:0] local_choice_t;
  typedef logic signed [LOCAL_SUM_W-1:0] local_sum_t;

  // Pattern tables and choosers, in flops
  local_ctr_t       [   LOCAL_ROWS-1:0]                    table0_q;
  local_ctr_t       [   LOCAL_ROWS-1:0]                    table1_q;
  local_choice_t    [LOCAL_ENTRIES-1:0]                    choice_q;

  // s2
  offset_t          [              1:0]                    s2_offset;
  logic             [              1:0]                    s2_branch;
  logic             [              1:0]                    s2_append;
  logic             [              1:0]                    s2_bit;
  logic             [              1:0]                    s2_hit;
  logic             [              1:0][LOCAL_ENTRY_W-1:0] s2_entry_id;
  logic             [              1:0][LOCAL_INDEX_W-1:0] s2_index0;
  logic             [              1:0][LOCAL_INDEX_W-1:0] s2_index1;
  local_slot_meta_t [              1:0]                    s2_meta;
  logic             [              1:0]                    s2_use;

  // s3
  local_slot_meta_t [              1:0]                    s3_meta_q;
  logic             [              1:0]                    s3_use_q;
  logic             [              1:0]                    s3_branch_q;
  logic             [              1:0]                    s3_jump_q;
  logic             [              1:0]                    s3_always_q;
  logic             [              1:0]                    s3_append;
  logic             [              1:0]                    s3_bit;

  // Restart and training
  vaddr_t           [              1:0]                    restart_addr;
  logic             [              1:0]                    restart_append;
  logic             [              1:0]                    restart_bit;
  vaddr_t           [              1:0]                    train_addr;
  logic             [              1:0]                    train_want;
  logic             [              1:0]                    alloc_valid;
  logic             [              1:0][LOCAL_ENTRY_W-1:0] alloc_entry;
  logic             [              1:0]                    train_same;
  logic             [              1:0]                    useful_set;
  logic             [              1:0][LOCAL_ENTRY_W-1:0] useful_entry;

  // Each counter c counts as 2c + 1
  function automatic local_sum_t local_sum(local_ctr_t counter0, local_ctr_t counter1);
    return (local_sum_t'(counter0) <<< 1) + (local_sum_t'(counter1) <<< 1) + local_sum_t'(2);
  endfunction

  function automatic local_sum_t local_magnitude(local_sum_t sum);
    return sum[LOCAL_SUM_W-1] ? -sum : sum;
  endfunction

  // Train when the sum's direction is wrong or its magnitude is low
  function automatic logic local_trains(local_sum_t sum, logic taken);
    return sum[LOCAL_SUM_W-1] == taken || local_magnitude(sum) < local_sum_t'(LOCAL_TRAIN);
  endfunction

  function automatic local_ctr_t ctr_step(local_ctr_t ctr, logic taken);
    if (taken) return (ctr == 3'sd3) ? ctr : ctr + 3'sd1;
    return (ctr == -3'sd4) ? ctr : ctr - 3'sd1;
  endfunction

  function automatic local_choice_t choice_step(local_choice_t choice, logic up);
    if (up) return (choice == 4'sd7) ? choice : choice + 4'sd1;
    return (choice == -4'sd8) ? choice : choice - 4'sd1;
  endfunction

  // s2: branch slots, their addresses and the bits they append
  always_comb begin
    logic [1:0] taken;
    taken = slot_taken(s2_entry, s2_dir);
    for (int unsigned k = 0; k < 2; k++) begin
      s2_offset[k] = s2_entry.slot[k].offset;
      s2_branch[k] = s2_ftb_hit && s2_entry.slot[k].valid && s2_entry.slot[k].kind == CFI_BRANCH;
    end
    s2_append[0] = cfg_hist && s2_branch[0];
    s2_bit[0]    = taken[0];
    s2_append[1] = cfg_hist && s2_branch[1] && !taken[0];
    s2_bit[1]    = taken[1];
  end

  // With the histories off, no outcome is appended and nothing holds s1, so
  // the pointers stay where they were and a restore still finds its bits
  logic hist_full;

  assign full = cfg_hist && hist_full;

  lvf_local_hist u_hist (
      .clk           (clk),
      .rst_n         (rst_n),
      .s2_block      (s2_block),
      .s2_pc         (s2_pc),
      .s2_offset     (s2_offset),
      .s2_branch     (s2_branch),
      .s2_append     (s2_append),
      .s2_bit        (s2_bit),
      .s2_hit        (s2_hit),
      .s2_entry      (s2_entry_id),
      .s2_index0     (s2_index0),
      .s2_index1     (s2_index1),
      .s1_ptr        (s1_ptr),
      .full          (hist_full),
      .s3_override   (s3_override),
      .s3_append     (s3_append),
      .s3_bit        (s3_bit),
      .restart_valid (restart_valid),
      .restart_ptr   (restart_ptr),
      .restart_addr  (restart_addr),
      .restart_append(restart_append),
      .restart_bit   (restart_bit),
      .train_valid   (train_valid),
      .train_addr    (train_addr),
      .train_want    (train_want),
      .train_ptr     (train_ptr),
      .useful_set    (useful_set),
      .useful_entry  (useful_entry),
      .alloc_valid   (alloc_valid),
      .alloc_entry   (alloc_entry)
  );

  // s2: read both tables at each slot's rows and sum the counters
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      logic [LOCAL_ENTRY_W-1:0] entry;
      local_sum_t sum;
      entry = s2_entry_id[k];
      s2_meta[k] = '0;
      s2_meta[k].index0 = s2_index0[k];
      s2_meta[k].index1 = s2_index1[k];
      sum = local_sum(table0_q[s2_meta[k].index0], table1_q[s2_meta[k].index1]);
      s2_meta[k].hit = s2_hit[k];
      s2_meta[k].entry = entry;
      s2_meta[k].local_taken = !sum[LOCAL_SUM_W-1];
      s2_meta[k].confident = local_magnitude(sum) >= local_sum_t'(LOCAL_CONFIDENT);
      s2_use[k] = cfg_local && s2_hit[k] && s2_meta[k].confident &&
          !choice_q[entry][LOCAL_CHOICE_W-1];
      if (!s2_hit[k]) s2_meta[k] = '0;
      s2_meta[k].branch = s2_branch[k];
      s2_meta[k].offset = s2_branch[k] ? s2_entry.slot[k].offset : '0;
    end
  end

  always_ff @(posedge clk) begin
    s3_meta_q <= s2_meta;
    s3_use_q  <= s2_use;
    for (int unsigned k = 0; k < 2; k++) begin
      s3_branch_q[k] <= s2_branch[k];
      s3_jump_q[k]   <= s2_ftb_hit && s2_entry.slot[k].valid && s2_entry.slot[k].kind != CFI_BRANCH;
      s3_always_q[k] <= s2_ftb_hit && s2_entry.slot[k].always_taken;
    end
  end

  // s3: final directions and the bits the block appends with them
  always_comb begin
    logic [1:0] taken;
    for (int unsigned k = 0; k < 2; k++) begin
      s3_taken[k] = s3_use_q[k] ? s3_meta_q[k].local_taken : s3_tsc_taken[k];
      taken[k] = s3_jump_q[k] || (s3_branch_q[k] && (s3_always_q[k] || s3_taken[k]));
      s3_meta[k] = s3_meta_q[k];
      s3_meta[k].tsc_taken = s3_tsc_taken[k];
    end
    s3_append[0] = cfg_hist && s3_branch_q[0];
    s3_bit[0]    = taken[0];
    s3_append[1] = cfg_hist && s3_branch_q[1] && !taken[0];
    s3_bit[1]    = taken[1];
  end

  // Restart: the redirected block's bits, as the global history rebuilds them
  always_comb begin
    logic [1:0] earlier;
    logic own;
    vaddr_t [1:0] slot_addr;
    for (int unsigned k = 0; k < 2; k++) begin
      earlier[k]   = restart_slot_valid[k] && restart_slot_offset[k] < restart_cfi_offset;
      slot_addr[k] = restart_start_pc + VADDR_W'({restart_slot_offset[k], 1'b0});
    end
    own = restart_cfi_valid && restart_cfi_kind == CFI_BRANCH;
    restart_addr   = '0;
    restart_append = '0;
    restart_bit    = '0;
    if (earlier[0]) begin
      restart_addr[0]   = slot_addr[0];
      restart_append[0] = 1'b1;
      if (earlier[1]) begin
        restart_addr[1]   = slot_addr[1];
        restart_append[1] = 1'b1;
      end else begin
        restart_addr[1]   = restart_cfi_pc;
        restart_append[1] = own;
        restart_bit[1]    = restart_cfi_taken;
      end
    end else if (earlier[1]) begin
      restart_addr[0]   = slot_addr[1];
      restart_append[0] = 1'b1;
      restart_addr[1]   = restart_cfi_pc;
      restart_append[1] = own;
      restart_bit[1]    = restart_cfi_taken;
    end else begin
      restart_addr[0]   = restart_cfi_pc;
      restart_append[0] = own;
      restart_bit[0]    = restart_cfi_taken;
    end
    if (!cfg_hist) restart_append = '0;
  end

  // Training: counters and choosers step from their current values, slot 1
  // after slot 0
  logic          [1:0] train_slot;
  logic          [1:0] table_train;
  local_ctr_t    [1:0] table0_new;
  local_ctr_t    [1:0] table1_new;
  logic          [1:0] choice_train;
  local_choice_t [1:0] choice_new;

  // A slot trains only the branch it looked up, and a branch asks for an
  // entry when it is new to the slot or TAGE-SC got it wrong
  always_comb begin
    for (int unsigned k = 0; k < 2; k++) begin
      train_addr[k] = train_pc + VADDR_W'({train_offset[k], 1'b0});
      train_same[k] = train_meta[k].branch && train_meta[k].offset == train_offset[k];
      train_want[k] = train_br_valid[k] &&
          (!train_same[k] || train_meta[k].tsc_taken != train_br_taken[k]);
      train_slot[k] = train_valid && train_br_valid[k] && train_same[k] && train_meta[k].hit;
      useful_set[k] = train_slot[k] && train_meta[k].confident &&
          train_meta[k].local_taken == train_br_taken[k];
      useful_entry[k] = train_meta[k].entry;
      choice_train[k] = train_slot[k] && train_meta[k].confident &&
          train_meta[k].local_taken != train_meta[k].tsc_taken;
    end
  end

  // Counter writes, made in the cycle after the packet
  typedef struct packed {
    logic                     valid;
    logic [LOCAL_INDEX_W-1:0] index0;
    logic [LOCAL_INDEX_W-1:0] index1;
    local_ctr_t               counter0;
    local_ctr_t               counter1;
  } table_write_t;

  table_write_t [1:0] write_q;

  for (genvar k = 0; k < 2; k++) begin : g_train
    local_ctr_t    stored0;
    local_ctr_t    stored1;
    local_choice_t choice;

    // Read through the writes still waiting, the later slot last
    always_comb begin
      stored0 = table0_q[train_meta[k].index0];
      stored1 = table1_q[train_meta[k].index1];
      for (int unsigned slot = 0; slot < 2; slot++) begin
        if (write_q[slot].valid && write_q[slot].index0 == train_meta[k].index0) begin
          stored0 = write_q[slot].counter0;
        end
        if (write_q[slot].valid && write_q[slot].index1 == train_meta[k].index1) begin
          stored1 = write_q[slot].counter1;
        end
      end
    end

    // Slot 1 reads what slot 0 writes in the same packet. It decides for
    // each pair of counters it may read before slot 0's decision picks one,
    // so the two decisions are not in series.
    if (k == 0) begin : g_first
      local_sum_t sum;
      assign sum = local_sum(stored0, stored1);
      assign table_train[0] = train_slot[0] && local_trains(sum, train_br_taken[0]);
      assign table0_new[0] = ctr_step(stored0, train_br_taken[0]);
      assign table1_new[0] = ctr_step(stored1, train_br_taken[0]);
      assign choice = choice_q[train_meta[0].entry];
    end else begin : g_second
      logic             use0;
      logic             use1;
      logic       [3:0] trains;
      local_ctr_t       step0;
      local_ctr_t       step1;

      always_comb begin
        for (int unsigned pick = 0; pick < 4; pick++) begin
          trains[pick] = local_trains(
            local_sum(
              pick[0] ? table0_new[0] : stored0, pick[1] ? table1_new[0] : stored1
            ),
            train_br_taken[1]
          );
        end
      end

      assign use0 = table_train[0] && train_meta[1].index0 == train_meta[0].index0;
      assign use1 = table_train[0] && train_meta[1].index1 == train_meta[0].index1;
      assign step0 = ctr_step(table0_new[0], train_br_taken[1]);
      assign step1 = ctr_step(table1_new[0], train_br_taken[1]);
      assign table_train[1] = train_slot[1] && trains[{use1, use0}];
      assign table0_new[1] = use0 ? step0 : ctr_step(stored0, train_br_taken[1]);
      assign table1_new[1] = use1 ? step1 : ctr_step(stored1, train_br_taken[1]);
      assign choice = (choice_train[0] && train_meta[1].entry == train_meta[0].entry) ?
          choice_new[0] : choice_q[train_meta[1].entry];
    end

    assign choice_new[k] = choice_step(choice, train_meta[k].local_taken == train_br_taken[k]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        write_q[k].valid    <= table_train[k];
        write_q[k].index0   <= train_meta[k].index0;
        write_q[k].index1   <= train_meta[k].index1;
        write_q[k].counter0 <= table0_new[k];
        write_q[k].counter1 <= table1_new[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table0_q <= '0;
      table1_q <= '0;
      choice_q <= '0;
    end else begin
      for (int unsigned k = 0; k < 2; k++) begin
        if (write_q[k].valid) begin
          table0_q[write_q[k].index0] <= write_q[k].counter0;
          table1_q[write_q[k].index1] <= write_q[k].counter1;
        end
        if (choice_train[k]) choice_q[train_meta[k].entry] <= choice_new[k];
      end

      // A new branch starts with a neutral chooser
      for (int unsigned k = 0; k < 2; k++) begin
        if (alloc_valid[k]) choice_q[alloc_entry[k]] <= '0;
      end
    end
  end

endmodule
