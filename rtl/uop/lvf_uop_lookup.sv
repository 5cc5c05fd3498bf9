// Micro-op cache lookup, U0 and U1

module lvf_uop_lookup
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    input uop_ctx_t ctx,

    // Lookup started in U0, beside the window request
    input  logic     lookup_valid,
    output logic     lookup_ready,
    input  ftq_ptr_t lookup_ptr,
    input  vaddr_t   lookup_vaddr,

    // Kills of the IFU
    input logic     kill_all,
    input logic     kill_valid,
    input ftq_ptr_t kill_ptr,
    input logic     ifu_redirect,

    // Registered clears, not yet in the line state
    input logic  clear_all,
    input logic  clear_asid,
    input asid_t clear_asid_value,

    // Tag read of the set
    output logic                                  u1_take,
    output uop_set_t                              tag_read_set,
    input  uop_tag_t [UOP_WAYS-1:0]               tag_rdata,
    output logic     [UOP_WAYS-1:0][UOP_SETS-1:0] u1_set_hot,
    input  logic     [UOP_WAYS-1:0]               way_valid,
    input  logic     [UOP_WAYS-1:0]               way_global,
    input  asid_t    [UOP_WAYS-1:0]               way_asid,

    // Fill write stage
    input logic     w_valid,
    input uop_set_t w_set,
    input uop_way_t w_way,

    // Block in U1 and its move to U2
    input  logic                                         u2_free,
    output logic                                         u1_valid,
    output vaddr_t                                       u1_vaddr,
    output logic       [UOP_WAYS-1:0]                    u1_written,
    output logic                                         u1_killed,
    output logic                                         u1_move,
    output uop_block_t                                   u1_block,
    output logic       [         1:0][1:0][UOP_WAYS-1:0] match,
    output logic                                         two_lines,
    output uop_way_t                                     way0,
    output uop_way_t                                     way1,
    output logic                                         expect_skip,

    // Early report of a lookup that U1 did not find
    output logic     miss_valid,
    output ftq_ptr_t miss_ptr
);

  function automatic uop_way_t encode(logic [UOP_WAYS-1:0] one_hot);
    uop_way_t way;
    way = '0;
    for (int w = 0; w < UOP_WAYS; w++) begin
      way |= one_hot[w] ? UOP_WAY_W'(w) : '0;
    end
    return way;
  endfunction

  ftq_ptr_t u1_ptr;
  logic     tag_read;

  assign u1_killed = u1_valid && uop_killed(u1_ptr, kill_all, kill_valid, kill_ptr);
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

  assign skid_killed = skid_valid && uop_killed(skid_ptr, kill_all, kill_valid, kill_ptr);
  // The tags are read whenever U1 can take a lookup, so the late request decision reaches
  // only U1's valid bit and not the SRAM enable
  assign u1_take = enable && (!u1_valid || u1_move || kill_all);
  assign skid_read = skid_valid && !skid_killed && u1_take;
  assign new_read = lookup_valid && enable && u1_take && !(skid_valid && !skid_killed);
  assign tag_read = skid_read || new_read;
  // Pick the address without the late kills. A waiting lookup goes first unless a back-end
  // flush or an IFU redirect removes it, and F0 sends only a redirect's fetch while one waits.
  // The lookup waiting in an IFU redirect cycle is always younger than the redirected entry.
  logic skid_first;

  assign skid_first = skid_valid && !kill_all && !ifu_redirect;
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
      u1_set_hot <= {UOP_WAYS{uop_set_hot(tag_read_set)}};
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

  assign expect_skip = ahead_valid && ahead_spill && ftq_ptr_inc(
      ahead_ptr
  ) == u1_ptr && u1_vaddr == ahead_seq;

  // U1: compare the ways for both lines and both skip forms, with a clear that is still
  // being written already applied
  uop_pc_tag_t                pc_tag;
  logic        [UOP_WAYS-1:0] way_live;
  logic        [UOP_WAYS-1:0] base_match;
  logic        [UOP_WAYS-1:0] stale_match;
  logic        [UOP_WAYS-1:0] tag_bad;
  logic                       skip_one;
  logic        [UOP_WAYS-1:0] hit0;
  logic        [UOP_WAYS-1:0] hit1;
  logic                       found0;
  logic                       found1;

  assign pc_tag = uop_pc_tag(u1_vaddr);

  always_comb begin
    for (int w = 0; w < UOP_WAYS; w++) begin
      uop_tag_t tag;
      tag = tag_rdata[w];
      way_live[w] = way_valid[w] && !clear_all &&
          !(clear_asid && !way_global[w] && way_asid[w] == clear_asid_value);
      base_match[w] = way_live[w] && !u1_written[w] && tag.pc == pc_tag &&
          tag.mode == ctx.mode && tag.priv == ctx.priv &&
          (way_global[w] || way_asid[w] == ctx.asid);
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


endmodule
