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

  logic         [UBTB_ENTRIES-1:0] valid_q;
  logic         [  UBTB_TAG_W-1:0] tag_q            [UBTB_ENTRIES];
  ftb_payload_t                    payload_q        [UBTB_ENTRIES];
  ctr2_t        [             1:0] ctr_q            [UBTB_ENTRIES];
  logic         [      PLRU_W-1:0] plru_q;

  logic         [UBTB_ENTRIES-1:0] s1_match;
  logic         [  UBTB_WAY_W-1:0] s1_way;
  ftb_payload_t                    s1_payload;
  ctr2_t        [             1:0] s1_ctr;
  ftb_entry_t                      s1_entry;

  logic         [UBTB_ENTRIES-1:0] train_match;
  logic         [  UBTB_WAY_W-1:0] train_way;
  logic         [  UBTB_WAY_W-1:0] victim;
  logic                            train_write_hit;
  logic                            train_write_new;
  logic         [  UBTB_WAY_W-1:0] train_target_way;
  ctr2_t        [             1:0] train_ctr;
  logic         [      PLRU_W-1:0] plru_mid;
  logic         [      PLRU_W-1:0] plru_next;

  // Look up every entry. Tags are unique, so the select is an AND-OR.
  always_comb begin
    s1_way = '0;
    s1_payload = '0;
    s1_ctr = '0;
    for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
      s1_match[way] = valid_q[way] && tag_q[way] == ubtb_tag(s1_pc);
      if (s1_match[way]) begin
        s1_way = s1_way | UBTB_WAY_W'(way);
        s1_payload = s1_payload | payload_q[way];
        s1_ctr = s1_ctr | ctr_q[way];
      end
    end
    s1_hit   = |s1_match;
    s1_entry = ftb_unpack(s1_pc, s1_bases, 1'b1, s1_payload);
    s1_pred  = entry_pred(s1_pc, s1_bases.line_next, s1_entry, {s1_ctr[1][1], s1_ctr[0][1]});
    s1_shift = entry_shift(s1_entry, {s1_ctr[1][1], s1_ctr[0][1]});
  end

  // Training lookup
  always_comb begin
    train_way = '0;
    for (int unsigned way = 0; way < UBTB_ENTRIES; way++) begin
      train_match[way] = valid_q[way] && tag_q[way] == ubtb_tag(train_pc);
      if (train_match[way]) train_way = train_way | UBTB_WAY_W'(way);
    end
    train_hit = |train_match;
  end

  assign train_write_hit  = train_valid && train_hit;
  assign train_write_new  = train_valid && !train_hit && train_alloc && train_entry_valid;
  assign train_target_way = train_hit ? train_way : victim;

  // Step the counters of a hit, or start a new entry toward its outcome
  always_comb begin
    for (int unsigned slot = 0; slot < 2; slot++) begin
      if (train_hit) begin
        train_ctr[slot] = train_br_valid[slot] ?
            ctr_step(ctr_q[train_way][slot], train_br_taken[slot]) : ctr_q[train_way][slot];
      end else begin
        train_ctr[slot] = (train_br_valid[slot] && !train_br_taken[slot]) ? 2'b01 : 2'b10;
      end
    end
  end

  // Replacement: the s1 touch first, then the training write
  lvf_plru #(
      .WAYS(UBTB_ENTRIES)
  ) u_plru_lookup (
      .state      (plru_q),
      .touch_valid(s1_touch && s1_hit),
      .touch_way  (s1_way),
      .next_state (plru_mid),
      // verilator lint_off PINCONNECTEMPTY
      // The victim is taken after both touches, from the second instance.
      .victim     ()
      // verilator lint_on PINCONNECTEMPTY
  );

  lvf_plru #(
      .WAYS(UBTB_ENTRIES)
  ) u_plru_train (
      .state      (plru_mid),
      .touch_valid(train_write_hit || train_write_new),
      .touch_way  (train_target_way),
      .next_state (plru_next),
      .victim     (victim)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      plru_q  <= '0;
    end else begin
      plru_q <= plru_next;
      if (train_write_new) valid_q[train_target_way] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (train_write_hit || train_write_new) begin
      ctr_q[train_target_way] <= train_ctr;
      if (train_entry_valid) payload_q[train_target_way] <= train_payload;
    end
    if (train_write_new) tag_q[train_target_way] <= ubtb_tag(train_pc);
  end

endmodule
