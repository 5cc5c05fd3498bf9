// Tagged geometric history predictor

module lvf_tage
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tage_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         init_valid,
    input  logic        [INIT_ROW_W-1:0] init_row,
    input  logic                         s0_valid,
    input  vaddr_t                       s0_pc,
    input  hist_state_t                  s0_hist,
    input  logic                         s1_advance,
    input  logic        [  BR_SLOTS-1:0] s1_base_taken,
    output logic        [  BR_SLOTS-1:0] s2_base_taken,
    output tage_meta_t                   s2_meta,
    input  logic                         train_valid,
    input  vaddr_t                       train_pc,
    input  hist_state_t                  train_hist,
    input  logic        [  BR_SLOTS-1:0] train_br_valid,
    input  logic        [  BR_SLOTS-1:0] train_br_taken,
    input  tage_meta_t                   train_meta
);

  // Write of one table, made in the cycle after training
  typedef struct packed {
    logic                     valid;
    tage_index_t              index;
    logic [TAGE_ROW_BITS-1:0] data;
    logic [TAGE_ROW_BITS-1:0] mask;
  } table_write_t;

  // s1
  vaddr_t                           s1_pc_q;
  hist_state_t                      s1_hist_q;
  logic        [   TAGE_BANK_W-1:0] s1_bank_q   [TAGE_TABLES];
  logic                             s1_half_q   [TAGE_TABLES];
  logic        [TAGE_WORD_BITS-1:0] rdata       [TAGE_TABLES] [TAGE_BANKS];
  logic        [   TAGE_TABLES-1:0] s1_hit      [   BR_SLOTS];
  tage_ctr_t   [   TAGE_TABLES-1:0] s1_ctr      [   BR_SLOTS];
  tage_u_t     [   TAGE_TABLES-1:0] s1_useful   [   BR_SLOTS];

  // s2
  logic        [   TAGE_TABLES-1:0] s2_hit_q    [   BR_SLOTS];
  tage_ctr_t   [   TAGE_TABLES-1:0] s2_ctr_q    [   BR_SLOTS];
  tage_u_t     [   TAGE_TABLES-1:0] s2_useful_q [   BR_SLOTS];
  logic        [      BR_SLOTS-1:0] s2_base_q;

  // Training state
  use_alt_t                         use_alt_q;
  logic        [        LFSR_W-1:0] lfsr_q;
  logic        [     U_RESET_W-1:0] u_count_q;
  logic                             u_phase_q;
  logic        [   TAGE_TABLES-1:0] write_valid;
  tage_index_t                      write_index [TAGE_TABLES];
  logic        [ TAGE_ROW_BITS-1:0] write_data  [TAGE_TABLES];
  logic        [ TAGE_ROW_BITS-1:0] write_mask  [TAGE_TABLES];

  // Useful counters that training wrote last, newer than any meta
  typedef struct packed {
    logic                   valid;
    tage_index_t            index;
    logic [BR_SLOTS-1:0]    known;
    tage_u_t [BR_SLOTS-1:0] useful;
  } recent_t;

  recent_t                           recent_q     [TAGE_TABLES] [U_RECENT];
  logic         [    U_RECENT_W-1:0] recent_ptr_q [TAGE_TABLES];
  logic         [      U_RECENT-1:0] recent_match [TAGE_TABLES];
  logic         [   TAGE_TABLES-1:0] recent_hit;
  logic         [    U_RECENT_W-1:0] recent_way   [TAGE_TABLES];
  logic                              recent_known [TAGE_TABLES] [BR_SLOTS];
  tage_u_t                           recent_u     [TAGE_TABLES] [BR_SLOTS];

  // Aging walk
  logic                              age_active_q;
  logic         [   TAGE_WORD_W-1:0] age_word_q;
  logic         [     AGE_BANKS-1:0] age_done_q;
  logic         [     AGE_BANKS-1:0] age_write;
  logic         [TAGE_WORD_BITS-1:0] age_mask;

  // Training decisions
  tage_index_t                       train_index  [TAGE_TABLES];
  tage_tag_t                         train_tag    [TAGE_TABLES];
  logic                              u_write      [TAGE_TABLES] [BR_SLOTS];
  tage_u_t                           u_wdata      [TAGE_TABLES] [BR_SLOTS];
  logic                              entry_write  [TAGE_TABLES] [BR_SLOTS];
  tage_entry_t                       entry_wdata  [TAGE_TABLES] [BR_SLOTS];
  table_write_t                      train_write  [TAGE_TABLES];
  use_alt_t                          use_alt_next;
  logic                              trained;
  logic                              u_age;

  // Keep the start and history terms of the s0 index as single nets, where
  // the per-bank address copies begin
  (* keep *)
  tage_index_t                       s0_pc_term;

  assign s0_pc_term = tage_pc_term(s0_pc);

  // s0: read one bank of every table
  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_table
    tage_index_t                   s0_hist_term;
    (* keep *)
    logic        [ TAGE_ROW_W-1:0] s0_hist_row;
    logic        [TAGE_BANK_W-1:0] s0_bank;
    logic                          s0_half;

    assign s0_hist_term = tage_hist_term(s0_hist, t);
    assign s0_hist_row = s0_hist_term[TAGE_ROW_W-1:0];
    assign s0_bank = s0_pc_term[TAGE_INDEX_W-1-:TAGE_BANK_W] ^
        s0_hist_term[TAGE_INDEX_W-1-:TAGE_BANK_W];
    assign s0_half = s0_pc_term[0] ^ s0_hist_row[0];

    always_ff @(posedge clk) begin
      if (s0_valid) begin
        s1_bank_q[t] <= s0_bank;
        s1_half_q[t] <= s0_half;
      end
    end

    for (genvar b = 0; b < TAGE_BANKS; b++) begin : g_bank
      logic                      ren;
      logic                      wen;
      logic                      train_wen;
      logic                      write_half;
      logic [   TAGE_WORD_W-1:0] waddr;
      logic [TAGE_WORD_BITS-1:0] wdata;
      logic [TAGE_WORD_BITS-1:0] wmask;

      // Give each bank its own copy of the last XOR of the read address, so
      // that no gate drives the address pins of more than one macro. The
      // attribute stops synthesis from merging the four equal copies.
      (* dont_touch = "true" *)
      logic [   TAGE_WORD_W-1:0] raddr;

      assign raddr = s0_pc_term[TAGE_ROW_W-1:1] ^ s0_hist_row[TAGE_ROW_W-1:1];
      assign ren = s0_valid && s0_bank == TAGE_BANK_W'(b);

      // Give the write port to the clear walk, else to the training write,
      // which the mask keeps to its own row of the word, else to aging
      assign write_half = write_index[t][0];
      assign train_wen = write_valid[t] &&
          write_index[t][TAGE_INDEX_W-1-:TAGE_BANK_W] == TAGE_BANK_W'(b);
      assign age_write[t*TAGE_BANKS+b] = age_active_q && !age_done_q[t*TAGE_BANKS+b] &&
          !init_valid && !train_wen;

      always_comb begin
        if (init_valid) begin
          wen   = init_row < INIT_ROW_W'(TAGE_BANK_WORDS);
          waddr = init_row[TAGE_WORD_W-1:0];
          wdata = '0;
          wmask = '1;
        end else if (train_wen) begin
          wen = 1'b1;
          waddr = write_index[t][TAGE_ROW_W-1:1];
          wdata = {write_data[t], write_data[t]};
          wmask = write_half ? {write_mask[t], TAGE_ROW_BITS'(0)} :
              {TAGE_ROW_BITS'(0), write_mask[t]};
        end else begin
          wen   = age_write[t*TAGE_BANKS+b];
          waddr = age_word_q;
          wdata = '0;
          wmask = age_mask;
        end
      end

      lvf_sram_1r1w #(
          .DEPTH(TAGE_BANK_WORDS),
          .WIDTH(TAGE_WORD_BITS)
      ) u_sram (
          .clk  (clk),
          .ren  (ren),
          .raddr(raddr),
          .rdata(rdata[t][b]),
          .wen  (wen),
          .waddr(waddr),
          .wdata(wdata),
          .wmask(wmask)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (s0_valid) begin
      s1_pc_q   <= s0_pc;
      s1_hist_q <= s0_hist;
    end
  end

  // s1: select the bank read and compare the tags
  always_comb begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      logic [TAGE_WORD_BITS-1:0] word;
      logic [TAGE_ROW_BITS-1:0] row;
      tage_tag_t tag;
      word = rdata[t][s1_bank_q[t]];
      row  = word[s1_half_q[t]*TAGE_ROW_BITS+:TAGE_ROW_BITS];
      tag  = tage_tag(s1_pc_q, s1_hist_q, t);
      for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
        tage_entry_t entry;
        entry = row[slot*TAGE_ENTRY_W+:TAGE_ENTRY_W];
        s1_hit[slot][t] = entry.valid && entry.tag == tag;
        s1_ctr[slot][t] = entry.ctr;
        s1_useful[slot][t] = row[TAGE_ENTRY_BITS+slot*TAGE_U_W+:TAGE_U_W];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s1_advance) begin
      s2_hit_q    <= s1_hit;
      s2_ctr_q    <= s1_ctr;
      s2_useful_q <= s1_useful;
      s2_base_q   <= s1_base_taken;
    end
  end

  // s2: provider, alternate and the direction
  always_comb begin
    for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
      logic provider_taken;
      logic alt_found;
      s2_meta[slot] = '0;
      s2_meta[slot].useful = s2_useful_q[slot];
      s2_meta[slot].alt_taken = s2_base_q[slot];
      alt_found = 1'b0;
      for (int t = TAGE_TABLES - 1; t >= 0; t--) begin
        if (s2_hit_q[slot][t]) begin
          if (!s2_meta[slot].hit) begin
            s2_meta[slot].hit = 1'b1;
            s2_meta[slot].provider = TAGE_TABLE_W'(t);
            s2_meta[slot].ctr = s2_ctr_q[slot][t];
          end else if (!alt_found) begin
            alt_found = 1'b1;
            s2_meta[slot].alt_taken = !s2_ctr_q[slot][t][TAGE_CTR_W-1];
          end
        end
      end
      provider_taken = !s2_meta[slot].ctr[TAGE_CTR_W-1];
      if (!s2_meta[slot].hit) begin
        s2_meta[slot].tage_taken = s2_base_q[slot];
      end else if (tage_weak(s2_meta[slot].ctr) && !use_alt_q[USE_ALT_W-1]) begin
        s2_meta[slot].tage_taken = s2_meta[slot].alt_taken;
      end else begin
        s2_meta[slot].tage_taken = provider_taken;
      end
    end
  end

  assign s2_base_taken = s2_base_q;

  // Training: rows and tags of the block
  always_comb begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      train_index[t] = tage_index(train_pc, train_hist, t);
      train_tag[t]   = tage_tag(train_pc, train_hist, t);
    end
  end

  // Find the last training write of each row. A row has one entry at most,
  // so the select is an AND-OR.
  always_comb begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      recent_way[t] = '0;
      for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
        recent_known[t][slot] = 1'b0;
        recent_u[t][slot] = '0;
      end
      for (int unsigned way = 0; way < U_RECENT; way++) begin
        recent_match[t][way] = recent_q[t][way].valid && recent_q[t][way].index == train_index[t];
        if (recent_match[t][way]) begin
          recent_way[t] = recent_way[t] | U_RECENT_W'(way);
          for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
            recent_known[t][slot] = recent_known[t][slot] | recent_q[t][way].known[slot];
            recent_u[t][slot] = recent_u[t][slot] | recent_q[t][way].useful[slot];
          end
        end
      end
      recent_hit[t] = |recent_match[t];
    end
  end

  // Decide the provider update, the useful steps and the allocation per
  // slot. Each useful counter comes from the last training write of its row
  // when one is kept, else from the meta.
  always_comb begin
    use_alt_next = use_alt_q;
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
        u_write[t][slot]     = 1'b0;
        u_wdata[t][slot]     = '0;
        entry_write[t][slot] = 1'b0;
        entry_wdata[t][slot] = '0;
      end
    end

    for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
      tage_slot_meta_t meta;
      logic outcome;
      logic provider_taken;
      logic allocate;
      logic [TAGE_TABLES-1:0] candidate;
      logic [TAGE_TABLES-1:0] free;
      logic [TAGE_TABLES-1:0] first;
      logic [TAGE_TABLES-1:0] second;
      logic [TAGE_TABLES-1:0] pick;
      tage_u_t [TAGE_TABLES-1:0] train_u;

      meta = train_meta[slot];
      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        train_u[t] = recent_known[t][slot] ? recent_u[t][slot] : meta.useful[t];
      end
      outcome = train_br_taken[slot];
      provider_taken = !meta.ctr[TAGE_CTR_W-1];

      // Step the provider and its useful counter
      if (train_valid && train_br_valid[slot] && meta.hit) begin
        entry_write[meta.provider][slot] = 1'b1;
        entry_wdata[meta.provider][slot] = '{
            valid: 1'b1,
            tag: train_tag[meta.provider],
            ctr: tage_ctr_step(meta.ctr, outcome)
        };
        if (provider_taken != meta.alt_taken) begin
          u_write[meta.provider][slot] = 1'b1;
          if (provider_taken == outcome) begin
            u_wdata[meta.provider][slot] = (train_u[meta.provider] == '1) ?
                train_u[meta.provider] : train_u[meta.provider] + 1'b1;
          end else begin
            u_wdata[meta.provider][slot] = (train_u[meta.provider] == '0) ?
                train_u[meta.provider] : train_u[meta.provider] - 1'b1;
          end
          if (tage_weak(meta.ctr)) begin
            use_alt_next = use_alt_step(use_alt_next, meta.alt_taken == outcome);
          end
        end
      end

      // Allocate above the provider on a wrong TAGE direction
      allocate = train_valid && train_br_valid[slot] && meta.tage_taken != outcome &&
          !(meta.hit && meta.provider == TAGE_TABLE_W'(TAGE_TABLES - 1));
      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        candidate[t] = !meta.hit || TAGE_TABLE_W'(t) > meta.provider;
        free[t] = candidate[t] && train_u[t] == '0;
      end
      first  = free & ~(free - 1'b1);
      second = (free & ~first) & ~((free & ~first) - 1'b1);
      pick   = (second != '0 && lfsr_q[slot]) ? second : first;

      for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
        if (allocate && free != '0 && pick[t]) begin
          entry_write[t][slot] = 1'b1;
          entry_wdata[t][slot] = '{
              valid: 1'b1,
              tag: train_tag[t],
              ctr: outcome ? 3'sd0 : -3'sd1
          };
          u_write[t][slot] = 1'b1;
          u_wdata[t][slot] = '0;
        end
        if (allocate && free == '0 && candidate[t]) begin
          u_write[t][slot] = 1'b1;
          u_wdata[t][slot] = train_u[t] - 1'b1;
        end
      end
    end
  end

  // Gather each table's writes into one masked row write
  always_comb begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      train_write[t].valid = 1'b0;
      train_write[t].index = train_index[t];
      train_write[t].data  = '0;
      train_write[t].mask  = '0;
      for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
        if (entry_write[t][slot]) begin
          train_write[t].valid = 1'b1;
          train_write[t].data[slot*TAGE_ENTRY_W+:TAGE_ENTRY_W] = entry_wdata[t][slot];
          train_write[t].mask[slot*TAGE_ENTRY_W+:TAGE_ENTRY_W] = '1;
        end
        if (u_write[t][slot]) begin
          train_write[t].valid = 1'b1;
          train_write[t].data[TAGE_ENTRY_BITS+slot*TAGE_U_W+:TAGE_U_W] = u_wdata[t][slot];
          train_write[t].mask[TAGE_ENTRY_BITS+slot*TAGE_U_W+:TAGE_U_W] = '1;
        end
      end
    end
  end

  // Writes waiting for the next cycle, one per table
  for (genvar t = 0; t < TAGE_TABLES; t++) begin : g_write
    lvf_train_write #(
        .INDEX_W(TAGE_INDEX_W),
        .DATA_W (TAGE_ROW_BITS)
    ) u_write_reg (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (train_write[t].valid),
        .in_index (train_write[t].index),
        .in_data  (train_write[t].data),
        .in_mask  (train_write[t].mask),
        .out_valid(write_valid[t]),
        .out_index(write_index[t]),
        .out_data (write_data[t]),
        .out_mask (write_mask[t])
    );
  end

  // Count trained packets, and start an aging walk when the count wraps
  assign trained = train_valid && train_br_valid != '0;
  assign u_age   = trained && u_count_q == '1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      use_alt_q <= '0;
      lfsr_q    <= LFSR_SEED;
      u_count_q <= '0;
      u_phase_q <= 1'b0;
    end else begin
      use_alt_q <= use_alt_next;
      if (trained) begin
        lfsr_q    <= (lfsr_q >> 1) ^ (lfsr_q[0] ? LFSR_TAPS : '0);
        u_count_q <= u_count_q + 1'b1;
      end
      if (u_age) u_phase_q <= !u_phase_q;
    end
  end

  // Keep the useful writes of each packet. Drop them all on the walks,
  // whose clears they would not see.
  always_ff @(posedge clk) begin
    for (int unsigned t = 0; t < TAGE_TABLES; t++) begin
      if (!rst_n || init_valid || u_age) begin
        recent_ptr_q[t] <= '0;
        for (int unsigned way = 0; way < U_RECENT; way++) recent_q[t][way].valid <= 1'b0;
      end else if (!age_active_q && (u_write[t][0] || u_write[t][1])) begin
        if (recent_hit[t]) begin
          for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
            if (u_write[t][slot]) begin
              recent_q[t][recent_way[t]].known[slot]  <= 1'b1;
              recent_q[t][recent_way[t]].useful[slot] <= u_wdata[t][slot];
            end
          end
        end else begin
          recent_q[t][recent_ptr_q[t]].valid <= 1'b1;
          recent_q[t][recent_ptr_q[t]].index <= train_index[t];
          for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
            recent_q[t][recent_ptr_q[t]].known[slot]  <= u_write[t][slot];
            recent_q[t][recent_ptr_q[t]].useful[slot] <= u_wdata[t][slot];
          end
          recent_ptr_q[t] <= recent_ptr_q[t] + 1'b1;
        end
      end
    end
  end

  // Clear the phase bit of every useful counter in the word
  always_comb begin
    age_mask = '0;
    for (int unsigned half = 0; half < TAGE_WORD_ROWS; half++) begin
      for (int unsigned slot = 0; slot < BR_SLOTS; slot++) begin
        age_mask[half*TAGE_ROW_BITS+TAGE_ENTRY_BITS+slot*TAGE_U_W+32'(u_phase_q)] = 1'b1;
      end
    end
  end

  // Move to the next word once every bank has aged this one
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_active_q <= 1'b0;
      age_word_q   <= '0;
      age_done_q   <= '0;
    end else if (u_age) begin
      age_active_q <= 1'b1;
      age_word_q   <= '0;
      age_done_q   <= '0;
    end else if (age_active_q) begin
      if ((age_done_q | age_write) == '1) begin
        age_done_q <= '0;
        age_word_q <= age_word_q + 1'b1;
        if (age_word_q == '1) age_active_q <= 1'b0;
      end else begin
        age_done_q <= age_done_q | age_write;
      end
    end
  end

endmodule
