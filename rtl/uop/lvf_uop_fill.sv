// Micro-op cache fill

module lvf_uop_fill
  import lvf_pkg::*;
  import lvf_uop_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     enable,
    input uop_ctx_t ctx,
    input logic     fill_stop,

    // Fill from F5
    input logic      fill_valid,
    input uop_fill_t fill,

    // State of the set being chosen
    output logic     [  UOP_WAYS-1:0][UOP_SETS-1:0] fl_set_hot,
    input  logic     [  UOP_WAYS-1:0]               choose_valid,
    input  uop_key_t [  UOP_WAYS-1:0]               choose_key,
    input  logic     [UOP_PLRU_W-1:0]               choose_plru,

    // Write stage, all from flops
    output logic                                                      w_valid,
    output uop_set_t                                                  w_set,
    output logic      [                      1:0]                     w_bank,
    output logic      [                      1:0][UOP_BANK_ROW_W-1:0] w_row,
    output uop_tag_t                                                  w_tag,
    output logic      [UOP_WAYS*UOP_TAG_BITS-1:0]                     w_wmask,
    output uop_line_t                                                 w_line,
    output logic      [            UOP_LINES-1:0]                     w_line_hot,
    output logic      [            UOP_LINES-1:0]                     w_stray_hot,
    output logic      [             UOP_SETS-1:0]                     w_set_hot,
    output uop_way_t                                                  w_way,
    output uop_key_t                                                  w_key,
    output logic                                                      w_global,
    output asid_t                                                     w_asid,
    output logic      [           UOP_PLRU_W-1:0]                     w_plru
);

  function automatic uop_way_t first_one(logic [UOP_WAYS-1:0] bits);
    uop_way_t way;
    way = '0;
    for (int w = UOP_WAYS - 1; w >= 0; w--) begin
      if (bits[w]) way = UOP_WAY_W'(w);
    end
    return way;
  endfunction

  // Take one block and choose the way of one line per cycle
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
      fl_set_hot <= {UOP_WAYS{uop_set_hot(uop_set(fill.start_pc))}};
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
    fill_tag.mode       = ctx.mode;
    fill_tag.priv       = ctx.priv;
    fill_tag.line_start = fl_second ? fl.end0 : block_end_t'(fl.skip);
    fill_tag.line_end   = fl_second ? fl.end1 : fl.end0;
    fill_tag.count      = fl_second ? fl.count1 : fl.count0;
    fill_tag.parity     = uop_tag_parity(fill_tag);
  end

  assign fill_key = uop_key(
      fill_tag.pc, fill_tag.skip, fill_tag.line, fill_tag.mode, fill_tag.priv
  );

  // Choose the way: the line with the same key, else an invalid way, else the victim. The
  // set is seen as this cycle's write leaves it, with its line valid and its stray invalid,
  // so that a key is never found in two ways. Line 1 of a block must go to the bank that
  // line 0 is not in, so a copy of it in the other bank is dropped by the same write.
  logic     [  UOP_WAYS-1:0] same_set_write;
  logic     [  UOP_WAYS-1:0] same_set_stray;
  logic     [  UOP_WAYS-1:0] w_stray;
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
      same_set_stray[w] = w_valid && w_set_hot == fl_set_hot[0] && w_stray[w];
      set_valid[w] = (choose_valid[w] && !same_set_stray[w]) || same_set_write[w];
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
      w_stray  <= stray;
      w_key    <= fill_key;
      w_global <= fl.global_page || ctx.mode == UOP_MODE_OFF;
      w_asid   <= ctx.asid;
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

endmodule
