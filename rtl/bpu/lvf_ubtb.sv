// Micro-BTB

module lvf_ubtb
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic               clk,
    input  logic               rst_n,
    input  vaddr_t             s1_pc,
    input  pc_bases_t          s1_bases,
    input  logic               s1_touch,
    output logic               s1_hit,
    output block_pred_t        s1_pred,
    output hist_shift_t        s1_shift,
    input  logic               train_valid,
    input  vaddr_t             train_pc,
    input  logic               train_entry_valid,
    input  ftb_payload_t       train_payload,
    input  logic         [1:0] train_br_valid,
    input  logic         [1:0] train_br_taken,
    input  logic               train_alloc,
    output logic               train_hit
);

  localparam int unsigned PLRU_W = UBTB_ENTRIES - 1;

  // Array write, decided by training and applied in the next cycle
  typedef struct packed {
    logic                  fill;
    logic                  payload_valid;
    logic [UBTB_WAY_W-1:0] way;
    logic [UBTB_TAG_W-1:0] tag;
    ftb_payload_t          payload;
    ctr2_t [1:0]           ctr;
  } ubtb_write_t;

  logic         [UBTB_ENTRIES-1:0] valid_q;
  logic         [  UBTB_TAG_W-1:0] tag_q            [UBTB_ENTRIES];
  ftb_payload_t                    payload_q        [UBTB_ENTRIES];
  ctr2_t        [             1:0] ctr_q            [UBTB_ENTRIES];
  logic         [      PLRU_W-1:0] plru_q;

  logic         [UBTB_ENTRIES-1:0] s1_match;
  ftb_payload_t                    s1_payload;
  ctr2_t        [             1:0] s1_ctr;
  ftb_entry_t                      s1_entry;

  logic                            write_valid_q;
  ubtb_write_t                     write_q;

  logic         [  UBTB_TAG_W-1:0] train_tag;
  logic         [UBTB_ENTRIES-1:0] train_match;
  logic         [  UBTB_WAY_W-1:0] train_way;
  logic         [  UBTB_WAY_W-1:0] victim;
  logic                            train_write_hit;
  logic                            train_write_new;
  logic         [  UBTB_WAY_W-1:0] train_target_way;
  ctr2_t        [             1:0] train_old_ctr;
  ctr2_t        [             1:0] train_ctr;
  logic         [      PLRU_W-1:0] plru_mid;
  logic         [  UBTB_WAY_W-1:0] touched_victim;
  logic         [      PLRU_W-1:0] touched_next;
  logic         [  UBTB_WAY_W-1:0] idle_victim;
  logic         [      PLRU_W-1:0] idle_next;
  logic         [      PLRU_W-1:0] plru_next;

  // Look up every entry. Tags are unique, so the select is an AND-OR.
  always_comb begin
    s1_payload = '0;
    s1_ctr = '0;
    for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
      s1_match[way] = valid_q[way] && tag_q[way] == ubtb_tag(s1_pc);
      if (s1_match[way]) begin
        s1_payload = s1_payload | payload_q[way];
        s1_ctr = s1_ctr | ctr_q[way];
      end
    end
    s1_hit   = |s1_match;
    s1_entry = ftb_unpack(s1_pc, s1_bases, 1'b1, s1_payload);
    s1_pred  = entry_pred(s1_pc, s1_bases.line_next, s1_entry, {s1_ctr[1][1], s1_ctr[0][1]});
    s1_shift = entry_shift(s1_entry, {s1_ctr[1][1], s1_ctr[0][1]});
  end

  // Look up the training block in the table as the pending write will leave
  // it. A second packet for the same block would otherwise miss and fill a
  // second way, or update a way that the pending fill gives to another block.
  assign train_tag = ubtb_tag(train_pc);

  always_comb begin
    train_way = '0;
    for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
      if (write_valid_q && write_q.fill && write_q.way == UBTB_WAY_W'(way)) begin
        train_match[way] = write_q.tag == train_tag;
      end else begin
        train_match[way] = valid_q[way] && tag_q[way] == train_tag;
      end
      if (train_match[way]) train_way = train_way | UBTB_WAY_W'(way);
    end
    train_hit = |train_match;
  end

  assign train_write_hit  = train_valid && train_hit;
  assign train_write_new  = train_valid && !train_hit && train_alloc && train_entry_valid;
  assign train_target_way = train_hit ? train_way : victim;

  // Step the counters of a hit, or start a new entry toward its outcome. A hit
  // on the way of the pending write steps that write's counters, which the
  // array does not hold yet.
  always_comb begin
    train_old_ctr = (write_valid_q && write_q.way == train_way) ? write_q.ctr : ctr_q[train_way];
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (train_hit) begin
        train_ctr[slot] = train_br_valid[slot] ?
            ctr_step(train_old_ctr[slot], train_br_taken[slot]) : train_old_ctr[slot];
      end else begin
        train_ctr[slot] = (train_br_valid[slot] && !train_br_taken[slot]) ? 2'b01 : 2'b10;
      end
    end
  end

  // Replacement: the s1 touch first, then the training write. Both outcomes
  // of the s1 touch are built and the late touch picks one at the end,
  // because it waits for the FTQ and the s2 override. Both touches take a
  // one-hot way, so no way is encoded and decoded again on the way to the
  // tree.
  if (UBTB_ENTRIES != 2 ** UBTB_WAY_W) begin : gen_ways_check
    $error("lvf_ubtb: the replacement tree needs a power-of-two entry count");
  end

  // Return the victim of one half of the tree, walked from its top node
  function automatic logic [UBTB_WAY_W-1:0] half_victim(logic [PLRU_W-1:0] state, logic right);
    logic [UBTB_WAY_W:0] node;
    node = (UBTB_WAY_W + 1)'({1'b1, right});
    for (int unsigned level = 1; level < UBTB_WAY_W; level++) begin
      node = {node[UBTB_WAY_W-1:0], state[node-1]};
    end
    return node[UBTB_WAY_W-1:0];
  endfunction

  // Point every node above a one-hot way away from it. Node n points right
  // when the way lies in its left half.
  function automatic logic [PLRU_W-1:0] touch_hot(logic [PLRU_W-1:0] state,
                                                  logic [UBTB_ENTRIES-1:0] hot);
    logic [PLRU_W-1:0] next_state;
    next_state = state;
    for (int unsigned node = 1; node <= PLRU_W; node++) begin
      int unsigned level;
      int unsigned span;
      int unsigned first;
      logic        below;
      logic        left;
      level = $clog2(node + 1) - 1;
      span  = UBTB_ENTRIES >> level;
      first = (node - (1 << level)) * span;
      below = 1'b0;
      left  = 1'b0;
      for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
        if (way >= first && way < first + span) below = below | hot[way];
        if (way >= first && way < first + span / 2) left = left | hot[way];
      end
      if (below) next_state[node-1] = left;
    end
    return next_state;
  endfunction

  // Touch the s1 hit from its match
  logic s1_hit_left;

  assign plru_mid    = touch_hot(plru_q, s1_match);
  assign s1_hit_left = |s1_match[UBTB_ENTRIES/2-1:0];

  // The victim after the s1 touch lies in the half away from the hit, whose
  // nodes the touch leaves alone, so both halves are walked from plru_q
  logic [UBTB_WAY_W-1:0] left_victim;
  logic [UBTB_WAY_W-1:0] right_victim;

  assign left_victim    = half_victim(plru_q, 1'b0);
  assign right_victim   = half_victim(plru_q, 1'b1);
  assign idle_victim    = plru_q[0] ? right_victim : left_victim;
  assign touched_victim = !s1_hit ? idle_victim : s1_hit_left ? right_victim : left_victim;

  // Touch the training way: the hit's match, or the victim's decode
  logic                    train_touch;
  logic [UBTB_ENTRIES-1:0] touched_hot;
  logic [UBTB_ENTRIES-1:0] idle_hot;

  assign train_touch = train_write_hit || train_write_new;

  always_comb begin
    touched_hot = '0;
    idle_hot    = '0;
    if (train_touch && train_hit) begin
      touched_hot = train_match;
      idle_hot    = train_match;
    end else if (train_touch) begin
      touched_hot[touched_victim] = 1'b1;
      idle_hot[idle_victim]       = 1'b1;
    end
  end

  assign touched_next = touch_hot(plru_mid, touched_hot);
  assign idle_next    = touch_hot(plru_q, idle_hot);
  assign victim       = s1_touch ? touched_victim : idle_victim;
  assign plru_next    = s1_touch ? touched_next : idle_next;

  // Register the write. The victim still depends on the late s1 touch, so
  // the array is written one cycle later to keep that path off the enables
  // of every entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid_q <= 1'b0;
    end else begin
      write_valid_q <= train_write_hit || train_write_new;
    end
  end

  always_ff @(posedge clk) begin
    if (train_write_hit || train_write_new) begin
      write_q.fill          <= train_write_new;
      write_q.payload_valid <= train_entry_valid;
      write_q.way           <= train_target_way;
      write_q.tag           <= train_tag;
      write_q.payload       <= train_payload;
      write_q.ctr           <= train_ctr;
    end
  end

  // Replacement state and valid bits
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      plru_q <= plru_next;
      if (write_valid_q && write_q.fill) valid_q[write_q.way] <= 1'b1;
    end
  end

  // Write the array
  always_ff @(posedge clk) begin
    if (write_valid_q) begin
      ctr_q[write_q.way] <= write_q.ctr;
      if (write_q.payload_valid) payload_q[write_q.way] <= write_q.payload;
      if (write_q.fill) tag_q[write_q.way] <= write_q.tag;
    end
  end

endmodule
