// Instruction cache arrays and lookup

module lvf_icache
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input  logic clk,
    input  logic rst_n,
    output logic init_done,
    input  logic fence_i,

    // F1 read of both lines
    input logic                           read,
    input logic [SET_W+LINE_OFFSET_W-1:1] read_addr,

    // F2 compare against the translated lines
    input  ppn_t [      LINES-1:0] f2_ppn,
    output logic [      LINES-1:0] f2_hit,
    output logic [      LINES-1:0] f2_parity,
    output logic [WINDOW_BITS-1:0] f2_window,

    // F2 outcome: the lookup leaves F2, and the lines it used
    input  logic             f2_done,
    input  logic [LINES-1:0] f2_used,
    output logic             parity_error,

    // Line of an MSHR's last beat, and its fill in the next cycle
    input logic                      line_valid,
    input mshr_key_t                 line_key,
    input logic      [LINE_BITS-1:0] line_data,
    input logic                      fill_valid,

    // Prefetch probe: tag read in a free cycle, compare in the next
    input  logic probe_read,
    input  set_t probe_set,
    input  ppn_t probe_ppn,
    output logic probe_hit
);

  typedef logic [CACHE_WAYS-1:0] way_mask_t;
  typedef logic [BANK_PARITY_W-1:0] bank_parity_t;
  typedef logic [TAG_ROW_W-1:0] tag_row_t;

  // Tag clear walk after reset
  logic     init_q;
  tag_row_t init_row_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      init_q <= 1'b1;
      init_row_q <= '0;
    end else if (init_q) begin
      init_row_q <= init_row_q + tag_row_t'(1);
      if (init_row_q == '1) init_q <= 1'b0;
    end
  end

  assign init_done = !init_q;

  // Read addresses: line 0 set, line 1 set, bank of the first chunk
  set_t [LINES-1:0] read_set;
  logic             read_swap;

  assign read_set[0] = read_addr[LINE_OFFSET_W+:SET_W];
  assign read_set[1] = read_set[0] + set_t'(1);
  assign read_swap   = read_addr[LINE_OFFSET_W-1];

  // F2 copies of the read addresses
  set_t [LINES-1:0] f2_set_q;
  logic             f2_swap_q;
  logic [      3:0] f2_rotate_q;

  always_ff @(posedge clk) begin
    if (read) begin
      f2_set_q <= read_set;
      f2_swap_q <= read_swap;
      f2_rotate_q <= read_addr[LINE_OFFSET_W-2:1];
    end
  end

  // Fill victim: the lowest invalid way, else the pseudo-LRU way
  way_mask_t                    valid_q           [CACHE_SETS];
  logic      [CACHE_PLRU_W-1:0] plru_q            [CACHE_SETS];

  set_t                         fill_set;
  logic      [CACHE_PLRU_W-1:0] fill_plru;
  logic      [CACHE_PLRU_W-1:0] fill_plru_touched;
  logic      [CACHE_PLRU_W-1:0] fill_plru_next;
  logic      [       WAY_W-1:0] fill_plru_victim;
  logic      [       WAY_W-1:0] fill_way;
  way_mask_t                    fill_ways;
  logic      [CACHE_PLRU_W-1:0] touch_plru_next   [     LINES];
  set_t      [       LINES-1:0] update_set_q;
  logic      [       LINES-1:0] touch_q;
  logic      [       WAY_W-1:0] touch_way_q       [     LINES];

  // Fill line, registered in the beat cycle
  // A fill is always of the line whose last beat came in the cycle before, so its set, tag word
  // and data are registered from the beat. The arrays take their own copies, to keep the write
  // data off long wires in the fill cycle.
  set_t                         fill_set_q;

  always_ff @(posedge clk) begin
    if (line_valid) fill_set_q <= line_key.set;
  end

  assign fill_set  = fill_set_q;

  // Chain the fill's touch after a pending touch of the same set. The victim itself ignores that
  // touch, so the victim path starts at the array.
  assign fill_plru = plru_q[fill_set];

  always_comb begin
    fill_plru_touched = fill_plru;
    for (int l = 0; l < LINES; l++) begin
      if (touch_q[l] && (update_set_q[l] == fill_set)) fill_plru_touched = touch_plru_next[l];
    end
  end

  always_comb begin
    way_mask_t invalid;
    invalid  = ~valid_q[fill_set];
    fill_way = fill_plru_victim;
    for (int w = CACHE_WAYS - 1; w >= 0; w--) begin
      if (invalid[w]) fill_way = WAY_W'(w);
    end
    fill_ways = fill_valid ? way_mask_t'(1 << fill_way) : '0;
  end

  // Separate victim and update instances
  logic [CACHE_PLRU_W-1:0] unused_victim_next;
  logic [       WAY_W-1:0] unused_fill_victim;

  lvf_plru #(
      .WAYS(CACHE_WAYS)
  ) u_fill_victim (
      .state      (fill_plru),
      .touch_valid(1'b0),
      .touch_way  ('0),
      .next_state (unused_victim_next),
      .victim     (fill_plru_victim)
  );

  lvf_plru #(
      .WAYS(CACHE_WAYS)
  ) u_fill_touch (
      .state      (fill_plru_touched),
      .touch_valid(fill_valid),
      .touch_way  (fill_way),
      .next_state (fill_plru_next),
      .victim     (unused_fill_victim)
  );

  // Tag arrays, banked by line parity
  logic [     BANKS-1:0][CACHE_WAYS-1:0][TAG_WORD_W-1:0] tag_rdata;
  logic [TAG_WORD_W-1:0]                                 line_tag_word;

  assign line_tag_word = {^line_key.ppn, line_key.ppn};

  for (genvar t = 0; t < BANKS; t++) begin : g_tag_bank
    tag_row_t read_row;
    logic     fill_here;

    assign read_row  = (read_set[0][0] == 1'(t)) ? read_set[0][SET_W-1:1] : read_set[1][SET_W-1:1];
    assign fill_here = fill_valid && (fill_set[0] == 1'(t));

    for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way
      logic                      write;
      tag_row_t                  row;
      tag_row_t                  fill_row_q;
      logic     [TAG_WORD_W-1:0] fill_word_q;

      // Copy the fill's row and tag word beside the array
      always_ff @(posedge clk) begin
        if (line_valid) begin
          fill_row_q  <= line_key.set[SET_W-1:1];
          fill_word_q <= line_tag_word;
        end
      end

      assign write = init_q || (fill_here && fill_ways[w]);

      // The probe only runs when F1 and the fill leave the array idle
      always_comb begin
        if (init_q) row = init_row_q;
        else if (fill_valid) row = fill_row_q;
        else if (probe_read) row = probe_set[SET_W-1:1];
        else row = read_row;
      end

      lvf_sram_1rw #(
          .DEPTH(TAG_ROWS),
          .WIDTH(TAG_WORD_W)
      ) u_tag (
          .clk  (clk),
          .en   (read || write || probe_read),
          .we   (write),
          .addr (row),
          .wdata(init_q ? '0 : fill_word_q),
          .rdata(tag_rdata[t][w])
      );
    end
  end

  // Data arrays, banked by address bit 5
  logic [BANKS-1:0][CACHE_WAYS-1:0][BANK_BITS-1:0] data_rdata;
  set_t [BANKS-1:0]                                read_bank_set;

  // Bank 0 holds the second chunk of a window that starts in the upper half of a line
  assign read_bank_set[0] = read_swap ? read_set[1] : read_set[0];
  assign read_bank_set[1] = read_set[0];

  // Data parity of a line, one bit per 64-bit word
  bank_parity_t [BANKS-1:0] line_parity;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int k = 0; k < BANK_PARITY_W; k++) begin
        line_parity[b][k] =
            even_parity(line_data[b*BANK_BITS+k*PARITY_WORD_BITS+:PARITY_WORD_BITS]);
      end
    end
  end

  // Data and its parity, one array of each per bank and way
  bank_parity_t [BANKS-1:0][CACHE_WAYS-1:0] f2_data_parity_q;

  for (genvar b = 0; b < BANKS; b++) begin : g_data_bank
    for (genvar w = 0; w < CACHE_WAYS; w++) begin : g_way
      bank_parity_t                 parity_q      [CACHE_SETS];
      set_t                         fill_row_q;
      logic         [BANK_BITS-1:0] fill_data_q;
      bank_parity_t                 fill_parity_q;

      // Copy the fill's row, data and parity beside the array
      always_ff @(posedge clk) begin
        if (line_valid) begin
          fill_row_q    <= line_key.set;
          fill_data_q   <= line_data[b*BANK_BITS+:BANK_BITS];
          fill_parity_q <= line_parity[b];
        end
      end

      lvf_sram_1rw #(
          .DEPTH(CACHE_SETS),
          .WIDTH(BANK_BITS)
      ) u_data (
          .clk  (clk),
          .en   (read || fill_ways[w]),
          .we   (fill_ways[w]),
          .addr (fill_valid ? fill_row_q : read_bank_set[b]),
          .wdata(fill_data_q),
          .rdata(data_rdata[b][w])
      );

      always_ff @(posedge clk) begin
        if (fill_ways[w]) parity_q[fill_row_q] <= fill_parity_q;
      end

      always_ff @(posedge clk) begin
        if (read) f2_data_parity_q[b][w] <= parity_q[read_bank_set[b]];
      end
    end
  end

  // Valid bits, read in F1 past the pending parity drops
  way_mask_t [LINES-1:0] drop_q;
  way_mask_t [LINES-1:0] read_valid;
  way_mask_t [LINES-1:0] f2_valid_q;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      read_valid[l] = valid_q[read_set[l]];
      for (int k = 0; k < LINES; k++) begin
        if (update_set_q[k] == read_set[l]) read_valid[l] = read_valid[l] & ~drop_q[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_q <= '0;
    end else if (fence_i) begin
      f2_valid_q <= '0;
    end else if (read) begin
      f2_valid_q <= read_valid;
    end
  end

  // F2 tag compare per line
  way_mask_t [LINES-1:0] hit_ways;
  way_mask_t [LINES-1:0] tag_bad;

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        logic [TAG_WORD_W-1:0] word;
        word = tag_rdata[f2_set_q[l][0]][w];
        tag_bad[l][w] = f2_valid_q[l][w] && (^word);
        hit_ways[l][w] = f2_valid_q[l][w] && !tag_bad[l][w] && (word[TAG_W-1:0] == f2_ppn[l]);
      end
    end
  end

  // F2 data parity per way, checked in parallel with the compare
  logic [BANKS-1:0][CACHE_WAYS-1:0] data_bad;

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      for (int w = 0; w < CACHE_WAYS; w++) begin
        bank_parity_t check;
        for (int k = 0; k < BANK_PARITY_W; k++) begin
          check[k] = even_parity(data_rdata[b][w][k*PARITY_WORD_BITS+:PARITY_WORD_BITS]);
        end
        data_bad[b][w] = check != f2_data_parity_q[b][w];
      end
    end
  end

  // Way select per bank: bank 0 belongs to line 1 when the window starts in the upper half
  way_mask_t [BANKS-1:0]                bank_ways;
  logic      [BANKS-1:0][BANK_BITS-1:0] bank_data;
  logic      [LINES-1:0]                line_data_bad;

  assign bank_ways[0] = f2_swap_q ? hit_ways[1] : hit_ways[0];
  assign bank_ways[1] = hit_ways[0];

  always_comb begin
    for (int b = 0; b < BANKS; b++) begin
      bank_data[b] = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        bank_data[b] = bank_data[b] | (data_rdata[b][w] & {BANK_BITS{bank_ways[b][w]}});
      end
    end
    line_data_bad[0] = ((hit_ways[0] & data_bad[1]) != '0) ||
        (!f2_swap_q && ((hit_ways[0] & data_bad[0]) != '0));
    line_data_bad[1] = f2_swap_q && ((hit_ways[1] & data_bad[0]) != '0);
  end

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      f2_hit[l] = (hit_ways[l] != '0) && !line_data_bad[l];
      f2_parity[l] = (tag_bad[l] != '0) || line_data_bad[l];
    end
  end

  // Rotate the 64-byte ring of the two chunks to the window start
  logic [2*BANK_PARCELS-1:0][15:0] ring;
  logic [               4:0]       rotate;

  assign ring   = {bank_data[1], bank_data[0]};
  assign rotate = {f2_swap_q, f2_rotate_q};

  always_comb begin
    for (int j = 0; j < WINDOW_PARCELS; j++) begin
      f2_window[j*16+:16] = ring[5'(rotate+5'(j))];
    end
  end

  // F2 outcome per line: ways to drop for parity, and the way to touch
  way_mask_t [LINES-1:0] drop_ways;
  logic      [LINES-1:0] touch;
  logic      [WAY_W-1:0] touch_way [LINES];

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      drop_ways[l] = '0;
      if (f2_done && f2_used[l]) begin
        drop_ways[l] = tag_bad[l] | (line_data_bad[l] ? hit_ways[l] : '0);
      end
      touch[l] = f2_done && f2_used[l] && f2_hit[l];
      touch_way[l] = '0;
      for (int w = 0; w < CACHE_WAYS; w++) begin
        touch_way[l] = touch_way[l] | (WAY_W'(w) & {WAY_W{hit_ways[l][w]}});
      end
    end
  end

  // Register the F2 updates and apply them in the next cycle, to keep the tag compare and the PMP
  // check off the per-set enables. A way that a fill rewrites in the F2 cycle is not dropped,
  // because its parity was checked on the old line.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      touch_q <= '0;
      drop_q  <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        touch_q[l] <= touch[l];
        drop_q[l]  <= drop_ways[l] & ~((fill_set == f2_set_q[l]) ? fill_ways : '0);
      end
    end
  end

  always_ff @(posedge clk) begin
    update_set_q <= f2_set_q;
    touch_way_q  <= touch_way;
  end

  // Count a lookup once, and only if it drops a way that is still valid. A second lookup that
  // read the way before the first one's drop landed finds it invalid here. A fill in this cycle
  // is left out, which keeps the fill's victim choice off the counter.
  always_comb begin
    parity_error = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      if ((drop_q[l] & valid_q[update_set_q[l]]) != '0) parity_error = 1'b1;
    end
  end

  // Probe of one set for the prefetcher, valid bits past the pending drops
  logic      probe_bank_q;
  way_mask_t probe_valid_q;
  way_mask_t probe_valid;

  always_comb begin
    probe_valid = valid_q[probe_set];
    for (int k = 0; k < LINES; k++) begin
      if (update_set_q[k] == probe_set) probe_valid = probe_valid & ~drop_q[k];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || fence_i) begin
      probe_valid_q <= '0;
    end else if (probe_read) begin
      probe_valid_q <= probe_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (probe_read) probe_bank_q <= probe_set[0];
  end

  always_comb begin
    probe_hit = 1'b0;
    for (int w = 0; w < CACHE_WAYS; w++) begin
      logic [TAG_WORD_W-1:0] word;
      word = tag_rdata[probe_bank_q][w];
      if (probe_valid_q[w] && !(^word) && (word[TAG_W-1:0] == probe_ppn)) probe_hit = 1'b1;
    end
  end

  for (genvar l = 0; l < LINES; l++) begin : g_touch
    logic [WAY_W-1:0] unused_victim;

    lvf_plru #(
        .WAYS(CACHE_WAYS)
    ) u_touch_plru (
        .state      (plru_q[update_set_q[l]]),
        .touch_valid(touch_q[l]),
        .touch_way  (touch_way_q[l]),
        .next_state (touch_plru_next[l]),
        .victim     (unused_victim)
    );
  end

  // Valid bits: fence.i clears all, then a fill sets its way over a parity drop
  always_ff @(posedge clk) begin
    if (!rst_n || fence_i) begin
      for (int s = 0; s < CACHE_SETS; s++) valid_q[s] <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (drop_q[l] != '0) valid_q[update_set_q[l]] <= valid_q[update_set_q[l]] & ~drop_q[l];
      end
      if (fill_valid) begin
        valid_q[fill_set] <= (valid_q[fill_set] & ~(fill_set == update_set_q[0] ? drop_q[0] : '0) &
            ~(fill_set == update_set_q[1] ? drop_q[1] : '0)) | fill_ways;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < CACHE_SETS; s++) plru_q[s] <= '0;
    end else begin
      for (int l = 0; l < LINES; l++) begin
        if (touch_q[l]) plru_q[update_set_q[l]] <= touch_plru_next[l];
      end
      if (fill_valid) plru_q[fill_set] <= fill_plru_next;
    end
  end

endmodule
