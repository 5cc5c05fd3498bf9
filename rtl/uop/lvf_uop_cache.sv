// Micro-op cache

module lvf_uop_cache
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic         enable,
    input be_redirect_t be_redirect,

    // Lookup started in U0, beside the window request
    input  logic     lookup_valid,
    output logic     lookup_ready,
    input  ftq_ptr_t lookup_ptr,
    input  vaddr_t   lookup_vaddr,

    // Kills of the IFU
    input logic     kill_all,
    input logic     kill_valid,
    input ftq_ptr_t kill_ptr,

    // Block in U3 and its decision
    output logic                        u3_valid,
    output ftq_ptr_t                    u3_ptr,
    output vaddr_t                      u3_vaddr,
    output logic                        u3_found,
    output logic                        u3_present,
    output logic                        u3_skip,
    output logic                        u3_two_lines,
    output logic      [UOP_COUNT_W-1:0] u3_count0,
    output logic      [UOP_COUNT_W-1:0] u3_count1,
    output uop_line_t [            1:0] u3_lines,
    output logic                        u3_data_bad,
    input  logic                        u3_decide,
    input  logic                        u3_hit,

    // Early report of a lookup that U1 did not find
    output logic     miss_valid,
    output ftq_ptr_t miss_ptr,

    // Fill from F5
    input logic      fill_valid,
    input uop_fill_t fill,

    output uop_events_t events
);

  uop_block_t u3_block;

  assign u3_ptr       = u3_block.ptr;
  assign u3_vaddr     = u3_block.vaddr;
  assign u3_found     = u3_block.found;
  assign u3_present   = u3_block.present;
  assign u3_skip      = u3_block.skip;
  assign u3_two_lines = u3_block.two_lines;
  assign u3_count0    = u3_block.count0;
  assign u3_count1    = u3_block.count1;

  function automatic logic stage_killed(ftq_ptr_t ptr, logic all, logic some, ftq_ptr_t some_ptr);
    return all || (some && ftq_younger(ptr, some_ptr));
  endfunction

  function automatic uop_way_t first_one(logic [UOP_WAYS-1:0] bits);
    uop_way_t way;
    way = '0;
    for (int w = UOP_WAYS - 1; w >= 0; w--) begin
      if (bits[w]) way = UOP_WAY_W'(w);
    end
    return way;
  endfunction

  function automatic uop_way_t encode(logic [UOP_WAYS-1:0] one_hot);
    uop_way_t way;
    way = '0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      way |= one_hot[w] ? UOP_WAY_W'(w) : '0;
    end
    return way;
  endfunction

  function automatic logic [UOP_SETS-1:0] set_hot(uop_set_t set);
    return UOP_SETS'(1) << set;
  endfunction

  // -------------------------------------------------------------------------
  // Context and invalidation
  // -------------------------------------------------------------------------

  uop_ctx_t                                   ctx_q;
  logic     [PMP_ENTRIES-1:0][           7:0] pmpcfg_q;
  logic     [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_q;
  uop_ctx_t                                   ctx_next;
  logic                                       pmp_change;
  logic                                       clear_all_q;
  logic                                       clear_asid_q;
  asid_t                                      clear_asid_value_q;

  always_comb begin
    ctx_next.priv = be_redirect.ctx.priv;
    ctx_next.asid = be_redirect.ctx.satp_asid;
    if (be_redirect.ctx.priv == PRIV_M || be_redirect.ctx.satp_mode == SATP_BARE) begin
      ctx_next.mode = UOP_MODE_OFF;
    end else if (be_redirect.ctx.satp_mode == SATP_SV48) begin
      ctx_next.mode = UOP_MODE_SV48;
    end else begin
      ctx_next.mode = UOP_MODE_SV39;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q.mode <= UOP_MODE_OFF;
      ctx_q.priv <= PRIV_M;
      ctx_q.asid <= '0;
      pmpcfg_q   <= '0;
      pmpaddr_q  <= '0;
    end else if (be_redirect.valid) begin
      ctx_q     <= ctx_next;
      pmpcfg_q  <= be_redirect.ctx.pmpcfg;
      pmpaddr_q <= be_redirect.ctx.pmpaddr;
    end
  end

  // Lines are not checked against PMP on a hit, so new PMP settings clear them all. The clear
  // is registered to keep the redirect port off the valid flops, and U1 masks it meanwhile.
  assign pmp_change = be_redirect.ctx.pmpcfg != pmpcfg_q || be_redirect.ctx.pmpaddr != pmpaddr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_all_q  <= 1'b0;
      clear_asid_q <= 1'b0;
    end else begin
      clear_all_q <= be_redirect.valid && (be_redirect.fence_i || pmp_change ||
          (be_redirect.sfence.valid && !be_redirect.sfence.asid_valid));
      clear_asid_q <= be_redirect.valid && be_redirect.sfence.valid &&
          be_redirect.sfence.asid_valid;
    end
  end

  always_ff @(posedge clk) begin
    clear_asid_value_q <= be_redirect.sfence.asid;
  end

  // Drop the fill on a redirect that clears lines or changes the context of its tag. Other
  // redirects leave the fetched bytes valid, so the fill carries on.
  logic fill_stop;

  assign fill_stop = be_redirect.valid && (be_redirect.fence_i || be_redirect.sfence.valid ||
      pmp_change || ctx_next != ctx_q);

  // -------------------------------------------------------------------------
  // Arrays
  // -------------------------------------------------------------------------

  logic                                                      tag_read;
  uop_set_t                                                  tag_read_set;
  uop_tag_t  [             UOP_WAYS-1:0]                     tag_rdata;
  logic      [UOP_WAYS*UOP_TAG_BITS-1:0]                     tag_wdata;
  logic                                                      u1_take;
  uop_line_t [                      1:0]                     data_rdata;

  // Fill write stage, all from flops
  logic                                                      w_valid;
  uop_set_t                                                  w_set;
  logic      [                      1:0]                     w_bank;
  logic      [                      1:0][UOP_BANK_ROW_W-1:0] w_row;
  uop_tag_t                                                  w_tag;
  logic      [UOP_WAYS*UOP_TAG_BITS-1:0]                     w_wmask;
  uop_line_t                                                 w_line;
  logic      [            UOP_LINES-1:0]                     w_line_hot;
  logic      [            UOP_LINES-1:0]                     w_stray_hot;
  logic      [             UOP_SETS-1:0]                     w_set_hot;
  uop_way_t                                                  w_way;
  uop_key_t                                                  w_key;
  logic                                                      w_global;
  asid_t                                                     w_asid;
  logic      [           UOP_PLRU_W-1:0]                     w_plru;

  lvf_sram_1r1w #(
      .DEPTH(UOP_SETS),
      .WIDTH(UOP_WAYS * UOP_TAG_BITS)
  ) u_tags (
      .clk  (clk),
      .ren  (u1_take),
      .raddr(tag_read_set),
      .rdata(tag_rdata),
      .wen  (w_valid),
      .waddr(w_set),
      .wdata(tag_wdata),
      .wmask(w_wmask)
  );

  assign tag_wdata = {UOP_WAYS{w_tag}};

  // Line state in flops
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] u1_set_hot;
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] u3_set_hot;
  logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] fl_set_hot;
  logic     [  UOP_WAYS-1:0]               way_valid;
  logic     [  UOP_WAYS-1:0]               way_global;
  asid_t    [  UOP_WAYS-1:0]               way_asid;
  logic     [  UOP_WAYS-1:0]               decide_valid;
  logic     [  UOP_WAYS-1:0]               choose_valid;
  uop_key_t [  UOP_WAYS-1:0]               choose_key;
  logic     [UOP_PLRU_W-1:0]               choose_plru;
  logic     [  UOP_SETS-1:0]               touch_set_q;
  logic     [UOP_PLRU_W-1:0]               touch_plru;
  logic     [ UOP_LINES-1:0]               drop_line;
  logic     [  UOP_SETS-1:0]               hit_plru_write;
  logic     [UOP_PLRU_W-1:0]               hit_plru_value;
  logic     [  UOP_SETS-1:0]               fill_plru_write;
  logic     [ UOP_LINES-1:0]               valid_lines;

  lvf_uop_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_all       (clear_all_q),
      .clear_asid      (clear_asid_q),
      .clear_asid_value(clear_asid_value_q),
      .read_set        (u1_set_hot),
      .read_valid      (way_valid),
      .read_global     (way_global),
      .read_asid       (way_asid),
      .decide_set      (u3_set_hot),
      .decide_valid    (decide_valid),
      .choose_set      (fl_set_hot),
      .choose_valid    (choose_valid),
      .choose_key      (choose_key),
      .choose_plru     (choose_plru),
      .touch_set       (touch_set_q),
      .touch_plru      (touch_plru),
      .write_line      (w_line_hot),
      .stray_line      (w_stray_hot),
      .write_global    (w_global),
      .write_asid      (w_asid),
      .write_key       (w_key),
      .drop_line       (drop_line),
      .hit_plru_write  (hit_plru_write),
      .hit_plru_value  (hit_plru_value),
      .fill_plru_write (fill_plru_write),
      .fill_plru_value (w_plru),
      .valid_lines     (valid_lines)
  );

  assign fill_plru_write = w_valid ? w_set_hot : '0;

  // -------------------------------------------------------------------------
  // Lookup pipeline
  // -------------------------------------------------------------------------

  logic                      u1_valid;
  ftq_ptr_t                  u1_ptr;
  vaddr_t                    u1_vaddr;
  logic       [UOP_WAYS-1:0] u1_written;
  logic                      u2_valid;
  uop_block_t                u2_block;
  logic                      u2_spoiled;
  logic                      u3_valid_q;

  logic                      u1_killed;
  logic                      u2_killed;
  logic                      u3_killed;
  logic                      u1_move;
  logic                      u2_move;
  (* keep *)
  logic                      u2_free;
  logic                      u3_free;
  logic                      u3_leave;

  assign u1_killed = u1_valid && stage_killed(u1_ptr, kill_all, kill_valid, kill_ptr);
  assign u2_killed = u2_valid && stage_killed(u2_block.ptr, kill_all, kill_valid, kill_ptr);
  assign u3_killed = u3_valid_q && stage_killed(u3_block.ptr, kill_all, kill_valid, kill_ptr);

  // A disabled cache empties its stages, and the cache path serves their blocks. Kills only
  // clear valid bits, so that they stay off the stage enables, except that a back-end flush
  // frees U1 for the lookup of its own fetch.
  assign u3_leave  = u3_valid_q && (u3_decide || u3_killed || !enable);
  assign u3_free   = !u3_valid_q || u3_decide || !enable;
  assign u2_move   = u2_valid && u3_free && enable;
  assign u2_free   = !u2_valid || u2_move || !enable;
  assign u1_move   = u1_valid && u2_free && enable;

  // U0: read the tags of the set. A lookup that U1 cannot take waits in a skid register,
  // and F0 holds its requests while the register is full, so the hold comes from a flop.
  logic     skid_valid;
  ftq_ptr_t skid_ptr;
  vaddr_t   skid_vaddr;
  logic     skid_killed;
  logic     skid_read;
  logic     new_read;
  ftq_ptr_t read_ptr;
  vaddr_t   read_vaddr;

  assign skid_killed = skid_valid && stage_killed(skid_ptr, kill_all, kill_valid, kill_ptr);
  // The tags are read whenever U1 can take a lookup, so the late request decision reaches
  // only U1's valid bit and not the SRAM enable
  assign u1_take = enable && (!u1_valid || u1_move || kill_all);
  assign skid_read = skid_valid && !skid_killed && u1_take;
  assign new_read = lookup_valid && enable && u1_take && !(skid_valid && !skid_killed);
  assign tag_read = skid_read || new_read;
  // Pick the address without the late kills: a waiting lookup goes first unless a back-end
  // flush removes it, and F0 sends no other request while one waits
  logic skid_first;

  assign skid_first = skid_valid && !kill_all;
  assign read_ptr = skid_first ? skid_ptr : lookup_ptr;
  assign read_vaddr = skid_first ? skid_vaddr : lookup_vaddr;
  assign tag_read_set = uop_set(read_vaddr);
  assign lookup_ready = rst_n && enable && !skid_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      skid_valid <= 1'b0;
    end else if (lookup_valid && enable && !new_read) begin
      skid_valid <= 1'b1;
    end else if (skid_read || skid_killed || !enable) begin
      skid_valid <= 1'b0;
    end
  end

  // Load the skid register with every lookup, which keeps the kills off its enable. A lookup
  // that U1 takes leaves the register invalid, so its copy there is never read.
  always_ff @(posedge clk) begin
    if (lookup_valid) begin
      skid_ptr   <= lookup_ptr;
      skid_vaddr <= lookup_vaddr;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
    end else if (tag_read) begin
      u1_valid <= 1'b1;
    end else if (u1_move || u1_killed || !enable) begin
      u1_valid <= 1'b0;
    end
  end

  // Load U1 whenever it can take a lookup, so that the late IFU redirect reaches only its
  // valid bit. A way that a fill writes in or after the tag read holds a stale tag word, so
  // U1 neither matches it nor takes its word for a parity error. The other ways stay usable.
  function automatic logic [UOP_WAYS-1:0] way_hot(uop_way_t way);
    return UOP_WAYS'(1) << way;
  endfunction

  always_ff @(posedge clk) begin
    if (u1_take) begin
      u1_ptr     <= read_ptr;
      u1_vaddr   <= read_vaddr;
      u1_set_hot <= {UOP_WAYS{set_hot(tag_read_set)}};
      u1_written <= (w_valid && w_set == tag_read_set) ? way_hot(w_way) : '0;
    end else if (w_valid && w_set == uop_set(u1_vaddr)) begin
      u1_written <= u1_written | way_hot(w_way);
    end
  end

  // Remember whether the lookup ahead found a block that spills into the next window
  logic     ahead_valid;
  ftq_ptr_t ahead_ptr;
  vaddr_t   ahead_seq;
  logic     ahead_spill;
  logic     expect_skip;

  assign expect_skip = ahead_valid && ahead_spill && ftq_ptr_inc(
      ahead_ptr
  ) == u1_ptr && u1_vaddr == ahead_seq;

  // U1: compare the ways for both lines and both skip forms, with a clear that is still
  // being written already applied
  uop_pc_tag_t                                   pc_tag;
  logic        [UOP_WAYS-1:0]                    way_live;
  logic        [UOP_WAYS-1:0]                    base_match;
  logic        [UOP_WAYS-1:0]                    stale_match;
  logic        [UOP_WAYS-1:0]                    tag_bad;
  logic        [         1:0][1:0][UOP_WAYS-1:0] match;
  logic                                          skip_one;
  logic        [UOP_WAYS-1:0]                    hit0;
  logic        [UOP_WAYS-1:0]                    hit1;
  logic                                          found0;
  logic                                          found1;
  uop_way_t                                      way0;
  uop_way_t                                      way1;
  logic                                          two_lines;
  uop_block_t                                    u1_block;

  assign pc_tag = uop_pc_tag(u1_vaddr);

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      uop_tag_t tag;
      tag = tag_rdata[w];
      way_live[w] = way_valid[w] && !clear_all_q &&
          !(clear_asid_q && !way_global[w] && way_asid[w] == clear_asid_value_q);
      base_match[w] = way_live[w] && !u1_written[w] && tag.pc == pc_tag &&
          tag.mode == ctx_q.mode && tag.priv == ctx_q.priv &&
          (way_global[w] || way_asid[w] == ctx_q.asid);
      stale_match[w] = way_live[w] && u1_written[w] && tag.pc == pc_tag && tag.line == 1'b0;
      tag_bad[w] = way_live[w] && !u1_written[w] && uop_tag_parity(tag) != tag.parity;
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < 2; s++) begin
          match[l][s][w] = base_match[w] && tag.line == l[0] && tag.skip == s[0];
        end
      end
    end
  end

  // Take the expected skip form when it is cached, else the other one
  assign skip_one  = expect_skip ? match[0][1] != '0 : match[0][0] == '0;
  assign hit0      = match[0][skip_one];
  assign hit1      = match[1][skip_one];
  assign found0    = hit0 != '0;
  assign found1    = hit1 != '0;
  assign way0      = encode(hit0);
  assign way1      = encode(hit1);
  assign two_lines = found0 && tag_rdata[way0].line_end < END_W'(BLOCK_PARCELS);

  // Line 1 must start where line 0 ends and sit in the other data bank
  logic lines_join;

  assign lines_join = found1 && tag_rdata[way1].line_start == tag_rdata[way0].line_end &&
      way1[UOP_WAY_W-1] != way0[UOP_WAY_W-1];

  always_comb begin
    u1_block           = '0;
    u1_block.ptr       = u1_ptr;
    u1_block.vaddr     = u1_vaddr;
    u1_block.found     = found0 && (!two_lines || lines_join) && tag_bad == '0;
    u1_block.present   = u1_block.found || stale_match != '0;
    u1_block.skip      = skip_one;
    u1_block.two_lines = two_lines;
    u1_block.count0    = tag_rdata[way0].count;
    u1_block.count1    = tag_rdata[way1].count;
    u1_block.way0      = way0;
    u1_block.way1      = way1;
    u1_block.tag_bad   = tag_bad;
  end

  // Report a lookup that U1 did not find in the next cycle, so that the memory side sends its
  // misses without waiting for U3. The report repeats while U1 holds the block.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      miss_valid <= 1'b0;
    end else begin
      miss_valid <= u1_valid && !u1_killed && enable && !u1_block.found;
    end
  end

  always_ff @(posedge clk) begin
    miss_ptr <= u1_ptr;
  end

  // Record the block as the lookup ahead of the next one
  block_end_t last_end;

  assign last_end = two_lines ? tag_rdata[way1].line_end : tag_rdata[way0].line_end;

  always_ff @(posedge clk) begin
    if (!rst_n || kill_all || !enable) begin
      ahead_valid <= 1'b0;
    end else if (u1_move) begin
      ahead_valid <= !u1_killed;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_move) begin
      ahead_ptr   <= u1_ptr;
      ahead_seq   <= u1_vaddr + VADDR_W'(32);
      ahead_spill <= u1_block.found && last_end == END_W'(WINDOW_PARCELS);
    end
  end

  // Read both lines as the block moves on, each from its own bank. The reads of both skip forms
  // are formed from the one-hot matches, and the skip choice selects between them last. These
  // selects and U2's free flag are kept as single nets, where the per-slice copies begin.
  logic [UOP_WAYS-1:0]                     line_short;
  (* keep *)
  logic [         1:0][1:0]                form_read;
  (* keep *)
  logic [         1:0][1:0][UOP_WAY_W-2:0] form_row;
  (* keep *)
  logic [         1:0]                     form_found;

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      line_short[w] = tag_rdata[w].line_end < END_W'(BLOCK_PARCELS);
    end
  end

  assign form_found[0] = match[0][0] != '0;
  assign form_found[1] = match[0][1] != '0;

  always_comb begin
    for (int s = 0; s < 2; s++) begin
      logic form_two;
      form_two = (match[0][s] & line_short) != '0;
      for (int b = 0; b < 2; b++) begin
        logic [UOP_BANK_WAYS-1:0] first;
        logic [UOP_BANK_WAYS-1:0] second;
        logic [UOP_BANK_WAYS-1:0] pick;
        logic                     second_here;
        first = match[0][s][b*UOP_BANK_WAYS+:UOP_BANK_WAYS];
        second = match[1][s][b*UOP_BANK_WAYS+:UOP_BANK_WAYS];
        second_here = form_two && second != '0;
        pick = second_here ? second : first;
        form_read[s][b] = first != '0 || second_here;
        form_row[s][b] = '0;
        for (int j = 0; j < UOP_BANK_WAYS; j++) begin
          form_row[s][b] |= pick[j] ? (UOP_WAY_W - 1)'(j) : '0;
        end
      end
    end
  end

  // Two data banks by the upper way bit, so that both lines of a block are read at once. Each
  // bank is cut into slices of whole macro columns, and every slice forms its own read address
  // and enable, so that no gate drives the pins of more than one slice.
  logic [1:0][UOP_LINE_BITS-1:0] data_rdata_bits;
  logic [UOP_LINE_BITS-1:0] w_line_bits;

  assign w_line_bits = w_line;

  for (genvar b = 0; b < 2; b++) begin : g_data_bank
    (* dont_touch = "true" *)
    uop_set_t read_set_q;
    (* dont_touch = "true" *)
    logic     bank_skip;
    (* dont_touch = "true" *)
    logic     bank_move;

    always_ff @(posedge clk) begin
      if (u1_take) begin
        read_set_q <= tag_read_set;
      end
    end

    assign bank_skip = expect_skip ? form_found[1] : !form_found[0];
    assign bank_move = u1_valid && u2_free && enable;

    for (genvar c = 0; c < UOP_DATA_SLICES; c++) begin : g_slice
      localparam int unsigned Low = c * UOP_DATA_SLICE_BITS;
      localparam int unsigned Width =
          (UOP_LINE_BITS - Low < UOP_DATA_SLICE_BITS) ? UOP_LINE_BITS - Low : UOP_DATA_SLICE_BITS;

      (* dont_touch = "true" *)
      logic [UOP_BANK_ROW_W-1:0] slice_raddr;
      (* dont_touch = "true" *)
      logic                      slice_ren;
      logic [         Width-1:0] slice_rdata;

      assign slice_raddr = {read_set_q, bank_skip ? form_row[1][b] : form_row[0][b]};
      assign slice_ren   = bank_move && (bank_skip ? form_read[1][b] : form_read[0][b]);

      lvf_sram_1r1w #(
          .DEPTH(UOP_BANK_ROWS),
          .WIDTH(Width)
      ) u_data (
          .clk  (clk),
          .ren  (slice_ren),
          .raddr(slice_raddr),
          .rdata(slice_rdata),
          .wen  (w_bank[b]),
          .waddr(w_row[b]),
          .wdata(w_line_bits[Low+:Width]),
          .wmask({Width{1'b1}})
      );

      assign data_rdata_bits[b][Low+:Width] = slice_rdata;
    end

    assign data_rdata[b] = data_rdata_bits[b];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
    end else if (u1_move) begin
      u2_valid <= !u1_killed;
    end else if (u2_move || u2_killed || !enable) begin
      u2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_move) begin
      u2_block <= u1_block;
      u2_spoiled <= w_valid && w_set == uop_set(
          u1_vaddr
      ) && (w_way == way0 || (two_lines && w_way == way1));
    end
  end

  // U3: both lines, with their data parity checked here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
    end else if (u2_move) begin
      u3_valid_q <= !u2_killed;
    end else if (u3_leave) begin
      u3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_move) begin
      u3_block       <= u2_block;
      u3_block.found <= u2_block.found && !u2_spoiled;
      u3_set_hot     <= {UOP_WAYS{set_hot(uop_set(u2_block.vaddr))}};
      u3_lines[0]    <= data_rdata[u2_block.way0[UOP_WAY_W-1]];
      u3_lines[1]    <= data_rdata[u2_block.way1[UOP_WAY_W-1]];
    end
  end

  logic [1:0][UOP_LINE_OPS-1:0] op_bad;

  always_comb begin
    for (int l = 0; l < 2; l++) begin
      for (int i = 0; i < UOP_LINE_OPS; i++) begin
        op_bad[l][i] = uop_op_parity(u3_lines[l][i]) != u3_lines[l][i].parity;
      end
    end
  end

  assign u3_valid = u3_valid_q && enable;
  assign u3_data_bad = u3_block.found &&
      (op_bad[0] != '0 || (u3_block.two_lines && op_bad[1] != '0));

  // Decide: the touches of a hit and the drops for parity are registered and land in the
  // next cycle. A decision there does not count a line that such a drop is removing.
  logic     [UOP_WAYS-1:0] drop_ways;
  logic                    drop_q;
  logic     [UOP_SETS-1:0] drop_set_q;
  logic     [UOP_WAYS-1:0] drop_ways_q;
  logic     [UOP_WAYS-1:0] dropping;
  logic                    parity_error_q;
  logic                    hit_q;
  logic                    hit_two_q;
  uop_way_t                hit_way0_q;
  uop_way_t                hit_way1_q;

  always_comb begin
    drop_ways = u3_block.tag_bad;
    if (u3_data_bad) begin
      drop_ways[u3_block.way0] = 1'b1;
      if (u3_block.two_lines) drop_ways[u3_block.way1] = 1'b1;
    end
    dropping = (drop_q && drop_set_q == u3_set_hot[0]) ? drop_ways_q : '0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_q         <= 1'b0;
      parity_error_q <= 1'b0;
      hit_q          <= 1'b0;
    end else begin
      drop_q         <= u3_valid && u3_decide && drop_ways != '0;
      parity_error_q <= u3_valid && u3_decide && (drop_ways & decide_valid & ~dropping) != '0;
      hit_q          <= u3_valid && u3_hit;
    end
  end

  always_ff @(posedge clk) begin
    drop_set_q  <= u3_set_hot[0];
    drop_ways_q <= drop_ways;
    touch_set_q <= u3_set_hot[0];
    hit_two_q   <= u3_block.two_lines;
    hit_way0_q  <= u3_block.way0;
    hit_way1_q  <= u3_block.way1;
  end

  always_comb begin
    for (int i = 0; i < UOP_LINES; i++) begin
      drop_line[i] = drop_q && drop_set_q[i/UOP_WAYS] && drop_ways_q[i%UOP_WAYS];
    end
  end

  // Touch the lines of a hit in the cycle after it
  logic     [UOP_PLRU_W-1:0] touch_next0;
  uop_way_t                  unused_victim0;
  uop_way_t                  unused_victim1;

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit0 (
      .state      (touch_plru),
      .touch_valid(1'b1),
      .touch_way  (hit_way0_q),
      .next_state (touch_next0),
      .victim     (unused_victim0)
  );

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_hit1 (
      .state      (touch_next0),
      .touch_valid(hit_two_q),
      .touch_way  (hit_way1_q),
      .next_state (hit_plru_value),
      .victim     (unused_victim1)
  );

  assign hit_plru_write      = hit_q ? touch_set_q : '0;

  assign events.lookup       = u3_valid && u3_decide;
  assign events.hit          = u3_valid && u3_hit;
  assign events.parity_error = parity_error_q;

  // -------------------------------------------------------------------------
  // Fill: choose the way of one line per cycle, then write it from flops
  // -------------------------------------------------------------------------

  logic      fl_valid;
  logic      fl_second;
  uop_fill_t fl;
  logic      fl_last;
  logic      fill_take;
  logic      fl_bank0;
  uop_way_t  fill_way;

  assign fl_last   = fl_valid && (fl_second || !fl.two_lines);
  assign fill_take = fill_valid && enable && !fill_stop && (!fl_valid || fl_last);

  always_ff @(posedge clk) begin
    if (!rst_n || fill_stop) begin
      fl_valid <= 1'b0;
    end else if (fill_take) begin
      fl_valid <= 1'b1;
    end else if (fl_last) begin
      fl_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      fl         <= fill;
      fl_second  <= 1'b0;
      fl_set_hot <= {UOP_WAYS{set_hot(uop_set(fill.start_pc))}};
    end else if (fl_valid) begin
      fl_second <= 1'b1;
      fl_bank0  <= fill_way[UOP_WAY_W-1];
    end
  end

  // Tag of the line being chosen
  uop_tag_t fill_tag;
  uop_key_t fill_key;

  always_comb begin
    fill_tag            = '0;
    fill_tag.pc         = uop_pc_tag(fl.start_pc);
    fill_tag.skip       = fl.skip;
    fill_tag.line       = fl_second;
    fill_tag.mode       = ctx_q.mode;
    fill_tag.priv       = ctx_q.priv;
    fill_tag.line_start = fl_second ? fl.end0 : block_end_t'(fl.skip);
    fill_tag.line_end   = fl_second ? fl.end1 : fl.end0;
    fill_tag.count      = fl_second ? fl.count1 : fl.count0;
    fill_tag.parity     = uop_tag_parity(fill_tag);
  end

  assign fill_key = uop_key(
      fill_tag.pc, fill_tag.skip, fill_tag.line, fill_tag.mode, fill_tag.priv
  );

  // Choose the way: the line with the same key, else an invalid way, else the victim. The
  // line being written in this cycle counts as valid. Line 1 of a block must go to the bank
  // that line 0 is not in, so a copy of it in the other bank is dropped by the same write.
  logic     [  UOP_WAYS-1:0] same_set_write;
  logic     [  UOP_WAYS-1:0] set_valid;
  uop_key_t [  UOP_WAYS-1:0] set_key;
  logic     [  UOP_WAYS-1:0] allowed;
  logic     [  UOP_WAYS-1:0] key_match;
  logic     [  UOP_WAYS-1:0] stray;
  uop_way_t                  plru_victim;
  uop_way_t                  bank_victim;
  logic     [UOP_PLRU_W-1:0] fill_plru;

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      same_set_write[w] = w_valid && w_set_hot == fl_set_hot[0] && w_way == UOP_WAY_W'(w);
      set_valid[w] = choose_valid[w] || same_set_write[w];
      set_key[w] = same_set_write[w] ? w_key : choose_key[w];
      allowed[w] = !fl_second || w[UOP_WAY_W-1] == !fl_bank0;
      key_match[w] = set_valid[w] && set_key[w] == fill_key;
    end
    stray = key_match & ~allowed;
  end

  lvf_plru #(
      .WAYS(UOP_WAYS)
  ) u_plru_fill (
      .state      (choose_plru),
      .touch_valid(1'b1),
      .touch_way  (fill_way),
      .next_state (fill_plru),
      .victim     (plru_victim)
  );

  // Walk the pseudo-LRU tree from the root of the bank's half
  always_comb begin
    logic bank;
    logic sub;
    bank = !fl_bank0;
    sub = choose_plru[1+int'(bank)];
    bank_victim = {bank, sub, choose_plru[3+2*int'(bank)+int'(sub)]};
  end

  always_comb begin
    if ((key_match & allowed) != '0) begin
      fill_way = first_one(key_match & allowed);
    end else if ((~set_valid & allowed) != '0) begin
      fill_way = first_one(~set_valid & allowed);
    end else if (fl_second) begin
      fill_way = bank_victim;
    end else begin
      fill_way = plru_victim;
    end
  end

  // Register the write. A redirect that stops the fill drops it, so a fence.i or sfence.vma
  // never meets a line chosen in its own cycle.
  logic choose_write;

  assign choose_write = fl_valid && enable && !fill_stop;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid <= 1'b0;
    end else begin
      w_valid <= choose_write;
    end
  end

  always_ff @(posedge clk) begin
    if (choose_write) begin
      w_set    <= uop_set(fl.start_pc);
      w_tag    <= fill_tag;
      w_line   <= fl_second ? fl.line1 : fl.line0;
      w_way    <= fill_way;
      w_key    <= fill_key;
      w_global <= fl.global_page || ctx_q.mode == UOP_MODE_OFF;
      w_asid   <= ctx_q.asid;
      w_plru   <= fill_plru;
      w_set_hot <= fl_set_hot[0];
      for (int b = 0; b < 2; b++) begin
        w_row[b] <= {uop_set(fl.start_pc), fill_way[UOP_WAY_W-2:0]};
      end
      for (int w = 0; w < UOP_WAYS; w++) begin
        w_wmask[w*UOP_TAG_BITS+:UOP_TAG_BITS] <= {UOP_TAG_BITS{fill_way == UOP_WAY_W'(w)}};
      end
    end
  end

  // The line selects are zero in a cycle without a write
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_bank      <= '0;
      w_line_hot  <= '0;
      w_stray_hot <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        w_bank[b] <= choose_write && fill_way[UOP_WAY_W-1] == b[0];
      end
      for (int i = 0; i < UOP_LINES; i++) begin
        w_line_hot[i] <= choose_write && fl_set_hot[i%UOP_WAYS][i/UOP_WAYS] &&
            fill_way == UOP_WAY_W'(i % UOP_WAYS);
        w_stray_hot[i] <= choose_write && fl_set_hot[i%UOP_WAYS][i/UOP_WAYS] && stray[i%UOP_WAYS];
      end
    end
  end

  // The redirect is read only for its context and invalidations
  logic unused_inputs;
  assign unused_inputs = ^{be_redirect.kind, be_redirect.ptr, be_redirect.offset,
      be_redirect.target, be_redirect.taken, be_redirect.sfence.addr_valid,
      be_redirect.sfence.addr, be_redirect.ctx.satp_ppn};

endmodule
