// Fetch target buffer

module lvf_ftb
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          init_valid,
    input  logic         [INIT_ROW_W-1:0] init_row,
    input  logic                          rd_valid,
    input  vaddr_t                        rd_pc,
    input  vaddr_t                        s1_pc,
    input  pc_bases_t                     s1_bases,
    output logic                          s1_hit,
    output logic         [ FTB_WAY_W-1:0] s1_way,
    output ftb_entry_t                    s1_entry,
    output logic         [ FTB_SEQ_W-1:0] s1_stamp,
    input  logic                          touch_valid,
    input  vaddr_t                        touch_pc,
    input  logic         [ FTB_WAY_W-1:0] touch_way,
    input  logic                          train_valid,
    input  vaddr_t                        train_pc,
    input  logic                          train_hit,
    input  logic         [ FTB_WAY_W-1:0] train_way,
    input  logic                          train_entry_valid,
    input  ftb_payload_t                  train_payload,
    input  logic         [ FTB_SEQ_W-1:0] train_stamp,
    output logic         [ FTB_BANKS-1:0] wbuf_full
);

  localparam int unsigned PLRU_W = FTB_WAYS - 1;
  localparam int unsigned WBUF_COUNT_W = $clog2(FTB_WBUF_DEPTH + 1);

  typedef struct packed {
    logic [FTB_INDEX_W-1:0] index;
    logic [FTB_WAY_W-1:0]   way;
    ftb_stored_t            data;
  } ftb_write_t;

  logic        [FTB_STORED_W-1:0] rdata             [                FTB_BANKS] [FTB_WAYS];
  ftb_stored_t                    stored            [                FTB_BANKS] [FTB_WAYS];
  logic        [   FTB_BANKS-1:0] bank_drain;
  logic        [   FTB_BANKS-1:0] wbuf_push;
  logic        [   FTB_BANKS-1:0] wbuf_empty;
  ftb_write_t                     wbuf_head         [                FTB_BANKS];
  ftb_write_t                     train_write;

  // Keep the s0 read index and bank selects as single nets, where the
  // per-way address copies begin
  (* keep *)
  logic        [ FTB_INDEX_W-1:0] rd_index;
  (* keep *)
  logic        [   FTB_BANKS-1:0] bank_read;

  logic        [      PLRU_W-1:0] plru_q            [FTB_BANKS * FTB_BANK_SETS];
  logic        [   FTB_SET_W-1:0] touch_set;
  logic        [   FTB_SET_W-1:0] train_set;
  logic        [      PLRU_W-1:0] touch_next;
  logic        [      PLRU_W-1:0] train_state;
  logic        [      PLRU_W-1:0] train_next;
  logic        [   FTB_WAY_W-1:0] train_victim;
  logic        [   FTB_WAY_W-1:0] train_target_way;
  logic                           train_write_valid;

  // Recent writes of each bank, so that a block that missed at prediction
  // finds the way that an older copy of it was given after the lookup
  typedef struct packed {
    logic [FTB_INDEX_W-1:0] index;
    logic [FTB_TAG_W-1:0]   tag;
    logic [FTB_WAY_W-1:0]   way;
  } recent_write_t;

  recent_write_t                    recent_q      [FTB_BANKS] [FTB_RECENT];
  logic          [  FTB_RECENT-1:0] recent_valid_q[FTB_BANKS];
  logic          [   FTB_SEQ_W-1:0] push_count_q  [FTB_BANKS];
  logic          [   FTB_SEQ_W-1:0] landed_count  [FTB_BANKS];
  logic          [   FTB_SEQ_W-1:0] read_landed_q [FTB_BANKS];
  logic          [WBUF_COUNT_W-1:0] wbuf_count    [FTB_BANKS];
  logic                             train_bank;
  logic          [   FTB_SEQ_W-1:0] train_unseen;
  logic          [  FTB_RECENT-1:0] recent_block;
  logic          [  FTB_RECENT-1:0] recent_slot;
  logic                             recent_hit;
  logic          [   FTB_WAY_W-1:0] recent_way;
  logic                             train_drop;

  // Read index of s0
  assign rd_index = ftb_index(rd_pc);

  // Banks and ways
  for (genvar bank = 0; bank < FTB_BANKS; bank++) begin : g_bank
    assign bank_read[bank]  = rd_valid && ftb_bank(rd_pc) == 1'(bank);
    assign bank_drain[bank] = !init_valid && !bank_read[bank] && !wbuf_empty[bank];
    // The training hold never pushes into a full buffer. Saying so here keeps
    // the s0 read, which frees an entry, off the buffer's write enables.
    assign wbuf_push[bank]  = train_write_valid && train_bank == 1'(bank) && !wbuf_full[bank];

    lvf_fifo #(
        .T    (ftb_write_t),
        .DEPTH(FTB_WBUF_DEPTH)
    ) u_wbuf (
        .clk      (clk),
        .rst_n    (rst_n),
        .push     (wbuf_push[bank]),
        .push_data(train_write),
        .full     (wbuf_full[bank]),
        .pop      (bank_drain[bank]),
        .pop_data (wbuf_head[bank]),
        .empty    (wbuf_empty[bank]),
        .count    (wbuf_count[bank])
    );

    // Count the writes of the bank that have reached the SRAM
    assign landed_count[bank] = push_count_q[bank] - FTB_SEQ_W'(wbuf_count[bank]);

    for (genvar way = 0; way < FTB_WAYS; way++) begin : g_way
      logic                    write_way;
      logic                    sram_en;
      logic                    sram_we;
      // Give each way its own address mux, so that no gate drives the address
      // pins of more than its three macros. The attribute stops synthesis from
      // merging the four equal copies of a bank back into one.
      (* dont_touch = "true" *)
      logic [ FTB_INDEX_W-1:0] sram_addr;
      logic [FTB_STORED_W-1:0] sram_wdata;

      // Give the port to the walk, then the read, then the buffer
      always_comb begin
        write_way = bank_drain[bank] && wbuf_head[bank].way == FTB_WAY_W'(way);
        sram_en   = init_valid || bank_read[bank] || write_way;
        sram_we   = init_valid || write_way;
        if (init_valid) begin
          sram_addr  = init_row;
          sram_wdata = '0;
        end else if (bank_read[bank]) begin
          sram_addr  = rd_index;
          sram_wdata = wbuf_head[bank].data;
        end else begin
          sram_addr  = wbuf_head[bank].index;
          sram_wdata = wbuf_head[bank].data;
        end
      end

      lvf_sram_1rw #(
          .DEPTH(FTB_BANK_SETS),
          .WIDTH(FTB_STORED_W)
      ) u_sram (
          .clk  (clk),
          .en   (sram_en),
          .we   (sram_we),
          .addr (sram_addr),
          .wdata(sram_wdata),
          .rdata(rdata[bank][way])
      );

      assign stored[bank][way] = ftb_stored_t'(rdata[bank][way]);
    end
  end

  // Match the s1 block in both banks and keep the bank it read, so the SRAM
  // output sees only the compare, one select and the region mux. The first
  // matching way wins.
  always_comb begin
    logic [FTB_BANKS-1:0][FTB_WAYS-1:0] match;
    logic [FTB_BANKS-1:0][FTB_WAYS-1:0] first;
    logic [FTB_WAYS-1:0] way_hit;
    ftb_payload_t payload;
    for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
      for (int unsigned way = 0; way < FTB_WAYS; way++) begin
        match[bank][way] = ftb_bank(s1_pc) == 1'(bank) && stored[bank][way].valid &&
            stored[bank][way].tag == ftb_tag(s1_pc);
      end
    end
    way_hit = '0;
    for (int unsigned way = 0; way < FTB_WAYS; way++) begin
      for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
        first[bank][way] = match[bank][way] && way_hit == '0;
      end
      for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
        way_hit[way] = way_hit[way] || match[bank][way];
      end
    end
    s1_hit  = |way_hit;
    s1_way  = '0;
    payload = '0;
    for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
      for (int unsigned way = 0; way < FTB_WAYS; way++) begin
        if (first[bank][way]) begin
          s1_way  = s1_way | FTB_WAY_W'(way);
          payload = payload | stored[bank][way].payload;
        end
      end
    end
    s1_entry = ftb_unpack(s1_pc, s1_bases, s1_hit, payload);
  end

  // Note how many writes of each bank the s0 read saw
  always_ff @(posedge clk) begin
    if (rd_valid) begin
      for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
        read_landed_q[bank] <= landed_count[bank];
      end
    end
  end

  assign s1_stamp  = read_landed_q[ftb_bank(s1_pc)];

  // Replacement: the s2 touch first, then the training write
  assign touch_set = ftb_set(touch_pc);
  assign train_set = ftb_set(train_pc);

  lvf_plru #(
      .WAYS(FTB_WAYS)
  ) u_plru_touch (
      .state      (plru_q[touch_set]),
      .touch_valid(touch_valid),
      .touch_way  (touch_way),
      .next_state (touch_next),
      // verilator lint_off PINCONNECTEMPTY
      // The victim is taken after both touches, from the second instance.
      .victim     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  assign train_state = (touch_valid && touch_set == train_set) ? touch_next : plru_q[train_set];

  // Look up the block in the recent writes of its bank
  assign train_bank  = ftb_bank(train_pc);

  always_comb begin
    recent_way = '0;
    for (int unsigned slot = 0; slot < FTB_RECENT; slot++) begin
      recent_block[slot] = recent_valid_q[train_bank][slot] &&
          recent_q[train_bank][slot].index == ftb_index(train_pc) &&
          recent_q[train_bank][slot].tag == ftb_tag(train_pc);
      if (recent_block[slot]) recent_way = recent_way | recent_q[train_bank][slot].way;
    end
    recent_hit = |recent_block;
  end

  // Write a hit back to its way, and a repeated miss to the way its first fill took
  always_comb begin
    if (train_hit) train_target_way = train_way;
    else if (recent_hit) train_target_way = recent_way;
    else train_target_way = train_victim;
  end

  // Drop a fill when the writes the lookup did not see are no longer all
  // recorded, because one of them may have filled the same block.
  assign train_unseen = push_count_q[train_bank] - train_stamp;
  assign train_drop = !train_hit && !recent_hit && train_unseen > FTB_SEQ_W'(FTB_RECENT);
  assign train_write_valid = train_valid && !train_drop;

  lvf_plru #(
      .WAYS(FTB_WAYS)
  ) u_plru_train (
      .state      (train_state),
      .touch_valid(train_write_valid),
      .touch_way  (train_target_way),
      .next_state (train_next),
      .victim     (train_victim)
  );

  always_ff @(posedge clk) begin
    if (init_valid) begin
      plru_q[{1'b0, init_row}] <= '0;
      plru_q[{1'b1, init_row}] <= '0;
    end else begin
      if (touch_valid) plru_q[touch_set] <= touch_next;
      if (train_write_valid) plru_q[train_set] <= train_next;
    end
  end

  // Record each write in the slot of its sequence number and forget older
  // ones of the same block or way. An invalidating write only forgets.
  always_comb begin
    for (int unsigned slot = 0; slot < FTB_RECENT; slot++) begin
      recent_slot[slot] = recent_valid_q[train_bank][slot] &&
          recent_q[train_bank][slot].index == ftb_index(train_pc) &&
          recent_q[train_bank][slot].way == train_target_way;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int unsigned bank = 0; bank < FTB_BANKS; bank++) begin
        recent_valid_q[bank] <= '0;
        push_count_q[bank]   <= '0;
      end
    end else if (train_write_valid) begin
      recent_valid_q[train_bank] <= recent_valid_q[train_bank] & ~recent_block & ~recent_slot;
      recent_valid_q[train_bank][push_count_q[train_bank][FTB_RECENT_W-1:0]] <= train_entry_valid;
      push_count_q[train_bank] <= push_count_q[train_bank] + FTB_SEQ_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (train_write_valid) begin
      recent_q[train_bank][push_count_q[train_bank][FTB_RECENT_W-1:0]] <= '{
          index: ftb_index(train_pc),
          tag: ftb_tag(train_pc),
          way: train_target_way
      };
    end
  end

  assign train_write = '{
          index: ftb_index(train_pc),
          way: train_target_way,
          data: '{valid: train_entry_valid, tag: ftb_tag(train_pc), payload: train_payload}
      };

endmodule
