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
    output logic                         u3_valid,
    output ftq_ptr_t                     u3_ptr,
    output vaddr_t                       u3_vaddr,
    output logic                         u3_found,
    output logic                         u3_skip,
    output logic                         u3_two_lines,
    output logic       [UOP_COUNT_W-1:0] u3_count0,
    output logic       [UOP_COUNT_W-1:0] u3_count1,
    output uop_line_t  [            1:0] u3_lines,
    output logic                         u3_data_bad,
    input  logic                         u3_decide,
    input  logic                         u3_hit,

    // Fill from F5
    input logic      fill_valid,
    input uop_fill_t fill,

    output uop_events_t events
);

  uop_block_t           u3_block;
  logic [UOP_LINES-1:0] valid_lines;
  logic                 fill_write;
  uop_set_t             fill_set;
  uop_way_t             fill_way;

  assign u3_ptr       = u3_block.ptr;
  assign u3_vaddr     = u3_block.vaddr;
  assign u3_found     = u3_block.found;
  assign u3_skip      = u3_block.skip;
  assign u3_two_lines = u3_block.two_lines;
  assign u3_count0    = u3_block.count0;
  assign u3_count1    = u3_block.count1;

  function automatic logic stage_killed(ftq_ptr_t ptr, logic all, logic some, ftq_ptr_t some_ptr);
    return all || (some && ftq_younger(ptr, some_ptr));
  endfunction

  function automatic uop_way_t encode(logic [UOP_WAYS-1:0] one_hot);
    uop_way_t way;
    way = '0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      way |= one_hot[w] ? UOP_WAY_W'(w) : '0;
    end
    return way;
  endfunction

  // -------------------------------------------------------------------------
  // Context and invalidation
  // -------------------------------------------------------------------------

  uop_ctx_t                               ctx_q;
  logic     [PMP_ENTRIES-1:0][       7:0] pmpcfg_q;
  logic     [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr_q;
  uop_ctx_t                               ctx_next;
  logic                                   pmp_change;
  logic                                   clear_all;
  logic                                   clear_asid;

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

  // Lines are not checked against PMP on a hit, so new PMP settings clear them all
  assign pmp_change = be_redirect.ctx.pmpcfg != pmpcfg_q || be_redirect.ctx.pmpaddr != pmpaddr_q;
  assign clear_all = be_redirect.valid && (be_redirect.fence_i || pmp_change ||
      (be_redirect.sfence.valid && !be_redirect.sfence.asid_valid));
  assign clear_asid = be_redirect.valid && be_redirect.sfence.valid &&
      be_redirect.sfence.asid_valid;

  // -------------------------------------------------------------------------
  // Arrays
  // -------------------------------------------------------------------------

  logic                                 tag_read;
  uop_set_t                             tag_read_set;
  uop_tag_t [UOP_WAYS-1:0]              tag_rdata;
  logic     [UOP_WAYS*UOP_TAG_BITS-1:0] tag_wdata;
  logic     [UOP_WAYS*UOP_TAG_BITS-1:0] tag_wmask;
  logic      [1:0]                      data_read;
  logic      [1:0][UOP_BANK_ROW_W-1:0]  data_read_row;
  uop_line_t [1:0]                      data_rdata;
  uop_line_t                            fill_line;
  uop_tag_t                             fill_tag;

  lvf_sram_1r1w #(
      .DEPTH(UOP_SETS),
      .WIDTH(UOP_WAYS * UOP_TAG_BITS)
  ) u_tags (
      .clk  (clk),
      .ren  (tag_read),
      .raddr(tag_read_set),
      .rdata(tag_rdata),
      .wen  (fill_write),
      .waddr(fill_set),
      .wdata(tag_wdata),
      .wmask(tag_wmask)
  );

  // Two data banks by the upper way bit, so that both lines of a block are read at once
  for (genvar b = 0; b < 2; b++) begin : g_data_bank
    lvf_sram_1r1w #(
        .DEPTH(UOP_BANK_ROWS),
        .WIDTH(UOP_LINE_BITS)
    ) u_data (
        .clk  (clk),
        .ren  (data_read[b]),
        .raddr(data_read_row[b]),
        .rdata(data_rdata[b]),
        .wen  (fill_write && fill_way[UOP_WAY_W-1] == b[0]),
        .waddr({fill_set, fill_way[UOP_WAY_W-2:0]}),
        .wdata(fill_line),
        .wmask({UOP_LINE_BITS{1'b1}})
    );
  end

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      tag_wdata[w*UOP_TAG_BITS+:UOP_TAG_BITS] = fill_tag;
      tag_wmask[w*UOP_TAG_BITS+:UOP_TAG_BITS] = {UOP_TAG_BITS{fill_way == UOP_WAY_W'(w)}};
    end
  end

  // Line state in flops
  logic                   fl_second;
  logic                   fl_bank0;
  uop_set_t               u1_set;
  logic [UOP_WAYS-1:0]    way_valid;
  logic [UOP_WAYS-1:0]    way_global;
  asid_t [UOP_WAYS-1:0]   way_asid;
  logic                   hit_touch;
  uop_set_t               decide_set;
  logic [UOP_WAYS-1:0]    drop_ways;
  logic                   drop_found;
  uop_key_t               fill_key;
  logic                   fill_global;

  lvf_uop_state u_state (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear_all       (clear_all),
      .clear_asid      (clear_asid),
      .clear_asid_value(be_redirect.sfence.asid),
      .read_set        (u1_set),
      .read_valid      (way_valid),
      .read_global     (way_global),
      .read_asid       (way_asid),
      .hit_valid       (hit_touch),
      .hit_set         (decide_set),
      .hit_way0        (u3_block.way0),
      .hit_two_lines   (u3_block.two_lines),
      .hit_way1        (u3_block.way1),
      .drop_set        (decide_set),
      .drop_ways       (drop_ways),
      .drop_found      (drop_found),
      .fill_write      (fill_write),
      .fill_set        (fill_set),
      .fill_key        (fill_key),
      .fill_global     (fill_global),
      .fill_asid       (ctx_q.asid),
      .fill_bank_valid (fl_second),
      .fill_bank       (!fl_bank0),
      .fill_way        (fill_way),
      .valid_lines     (valid_lines)
  );

  // -------------------------------------------------------------------------
  // Lookup pipeline
  // -------------------------------------------------------------------------

  logic            u1_valid;
  ftq_ptr_t        u1_ptr;
  vaddr_t          u1_vaddr;
  logic            u1_spoiled;
  logic            u2_valid;
  uop_block_t      u2_block;
  logic            u2_spoiled;
  logic            u3_valid_q;

  logic u1_killed;
  logic u2_killed;
  logic u3_killed;
  logic u1_move;
  logic u2_done;
  logic u2_move;
  logic u2_free;
  logic u3_free;
  logic u3_leave;

  assign u1_killed = u1_valid && stage_killed(u1_ptr, kill_all, kill_valid, kill_ptr);
  assign u2_killed = u2_valid && stage_killed(u2_block.ptr, kill_all, kill_valid, kill_ptr);
  assign u3_killed = u3_valid_q && stage_killed(u3_block.ptr, kill_all, kill_valid, kill_ptr);

  // A disabled cache empties its stages, and the cache path serves their blocks
  assign u3_leave = u3_valid_q && (u3_decide || u3_killed || !enable);
  assign u3_free = !u3_valid_q || u3_leave;
  assign u2_done = u2_valid;
  assign u2_move = u2_done && u3_free && !u2_killed && enable;
  assign u2_free = !u2_valid || u2_move || u2_killed || !enable;
  assign u1_move = u1_valid && u2_free && !u1_killed && enable;
  assign lookup_ready = rst_n && enable && (!u1_valid || u1_move || u1_killed);

  // U0: read the tags of the set
  assign tag_read = lookup_valid && lookup_ready;
  assign tag_read_set = uop_set(lookup_vaddr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u1_valid <= 1'b0;
    end else if (tag_read) begin
      u1_valid <= 1'b1;
    end else if (u1_move || u1_killed || !enable) begin
      u1_valid <= 1'b0;
    end
  end

  // A fill of the set after the tag read leaves the tags stale
  always_ff @(posedge clk) begin
    if (tag_read) begin
      u1_ptr     <= lookup_ptr;
      u1_vaddr   <= lookup_vaddr;
      u1_spoiled <= fill_write && fill_set == tag_read_set;
    end else if (fill_write && fill_set == u1_set) begin
      u1_spoiled <= 1'b1;
    end
  end

  // U1: compare the ways for both lines and both skip forms
  uop_pc_tag_t                  pc_tag;
  logic        [UOP_WAYS-1:0]   base_match;
  logic        [UOP_WAYS-1:0]   tag_bad;
  logic        [1:0][1:0][UOP_WAYS-1:0] match;
  logic                         skip_one;
  logic        [UOP_WAYS-1:0]   hit0;
  logic        [UOP_WAYS-1:0]   hit1;
  logic                         found0;
  logic                         found1;
  uop_way_t                     way0;
  uop_way_t                     way1;
  logic                         two_lines;
  uop_block_t                   u1_block;

  assign u1_set = uop_set(u1_vaddr);
  assign pc_tag = uop_pc_tag(u1_vaddr);

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      uop_tag_t tag;
      tag = tag_rdata[w];
      base_match[w] = way_valid[w] && tag.pc == pc_tag && tag.mode == ctx_q.mode &&
          tag.priv == ctx_q.priv && (way_global[w] || way_asid[w] == ctx_q.asid);
      tag_bad[w] = way_valid[w] && uop_tag_parity(tag) != tag.parity;
      for (int l = 0; l < 2; l++) begin
        for (int s = 0; s < 2; s++) begin
          match[l][s][w] = base_match[w] && tag.line == l[0] && tag.skip == s[0];
        end
      end
    end
  end

  assign skip_one  = match[0][0] == '0;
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
    u1_block.found     = found0 && (!two_lines || lines_join) && tag_bad == '0 && !u1_spoiled;
    u1_block.skip      = skip_one;
    u1_block.two_lines = two_lines;
    u1_block.count0    = tag_rdata[way0].count;
    u1_block.count1    = tag_rdata[way1].count;
    u1_block.way0      = way0;
    u1_block.way1      = way1;
    u1_block.tag_bad   = tag_bad;
  end

  // Read both lines as the block moves on, each from its own bank
  always_comb begin
    for (int b = 0; b < 2; b++) begin
      logic line1_here;
      line1_here = u1_block.two_lines && way1[UOP_WAY_W-1] == b[0];
      data_read[b] = u1_move && u1_block.found && (way0[UOP_WAY_W-1] == b[0] || line1_here);
      data_read_row[b] = line1_here ? {u1_set, way1[UOP_WAY_W-2:0]} :
          {u1_set, way0[UOP_WAY_W-2:0]};
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u2_valid <= 1'b0;
    end else if (u1_move) begin
      u2_valid <= 1'b1;
    end else if (u2_move || u2_killed || !enable) begin
      u2_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u1_move) begin
      u2_block   <= u1_block;
      u2_spoiled <= fill_write && fill_set == u1_set;
    end
  end

  // U3: both lines, with their data parity checked here
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      u3_valid_q <= 1'b0;
    end else if (u2_move) begin
      u3_valid_q <= 1'b1;
    end else if (u3_leave) begin
      u3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (u2_move) begin
      u3_block       <= u2_block;
      u3_block.found <= u2_block.found && !u2_spoiled;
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

  // Decide: touch the lines of a hit, and drop the ways with parity errors
  logic parity_error_q;

  assign decide_set = uop_set(u3_block.vaddr);
  assign hit_touch = u3_valid && u3_hit;

  always_comb begin
    drop_ways = '0;
    if (u3_valid && u3_decide) begin
      drop_ways = u3_block.tag_bad;
      if (u3_data_bad) begin
        drop_ways[u3_block.way0] = 1'b1;
        if (u3_block.two_lines) drop_ways[u3_block.way1] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      parity_error_q <= 1'b0;
    end else begin
      parity_error_q <= drop_ways != '0 && drop_found;
    end
  end

  assign events.lookup       = u3_valid && u3_decide;
  assign events.hit          = u3_valid && u3_hit;
  assign events.parity_error = parity_error_q;

  // -------------------------------------------------------------------------
  // Fill, one line per cycle
  // -------------------------------------------------------------------------

  logic      fl_valid;
  uop_fill_t fl;
  logic      fl_last;
  logic      fill_take;

  assign fl_last   = fl_valid && (fl_second || !fl.two_lines);
  assign fill_take = fill_valid && enable && !be_redirect.valid && (!fl_valid || fl_last);

  always_ff @(posedge clk) begin
    if (!rst_n || be_redirect.valid) begin
      fl_valid <= 1'b0;
    end else if (fill_take) begin
      fl_valid <= 1'b1;
    end else if (fl_last) begin
      fl_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fill_take) begin
      fl        <= fill;
      fl_second <= 1'b0;
    end else if (fl_valid) begin
      fl_second <= 1'b1;
      fl_bank0  <= fill_way[UOP_WAY_W-1];
    end
  end

  // Drop the write in the cycle of any back-end redirect, so that fence.i and sfence.vma
  // never meet a line that was fetched before them
  assign fill_write = fl_valid && enable && !be_redirect.valid;
  assign fill_set   = uop_set(fl.start_pc);
  assign fill_line  = fl_second ? fl.line1 : fl.line0;
  assign fill_global = fl.global_page || ctx_q.mode == UOP_MODE_OFF;

  always_comb begin
    fill_tag          = '0;
    fill_tag.pc       = uop_pc_tag(fl.start_pc);
    fill_tag.skip     = fl.skip;
    fill_tag.line     = fl_second;
    fill_tag.mode     = ctx_q.mode;
    fill_tag.priv     = ctx_q.priv;
    fill_tag.line_start = fl_second ? fl.end0 : block_end_t'(fl.skip);
    fill_tag.line_end = fl_second ? fl.end1 : fl.end0;
    fill_tag.count    = fl_second ? fl.count1 : fl.count0;
    fill_tag.parity   = uop_tag_parity(fill_tag);
  end

  assign fill_key = uop_key(fill_tag.pc, fill_tag.skip, fill_tag.line, fill_tag.mode,
                            fill_tag.priv);

  // The redirect is read only for its context and invalidations
  logic unused_inputs;
  assign unused_inputs = ^{be_redirect.kind, be_redirect.ptr, be_redirect.offset,
      be_redirect.target, be_redirect.taken, be_redirect.sfence.addr_valid,
      be_redirect.sfence.addr, be_redirect.ctx.satp_ppn};

endmodule
