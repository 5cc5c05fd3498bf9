// Next-line predictor

module lvf_nlp
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    input  vaddr_t                      s1_pc,
    input  pc_bases_t                   s1_bases,
    output logic                        s1_hit,
    output block_pred_t                 s1_pred,
    output hist_shift_t                 s1_shift,
    input  logic                        train_valid,
    input  vaddr_t                      train_pc,
    input  logic                        train_taken,
    input  offset_t                     train_offset,
    input  logic                        train_is_rvc,
    input  logic                        train_taken_is_br,
    input  logic                        train_br_before,
    input  logic        [JMP_LOW_W-1:0] train_target_low,
    input  region_e                     train_region,
    input  logic                        train_fall_valid,
    input  offset_t                     train_fall_through,
    input  logic                        train_two_br,
    input  logic                        train_ubtb_hit,
    output logic                        train_alloc
);

  // A far region marks a block that falls through after one or two not-taken
  // branches. Its offset then holds the fall-through, with 0 for 16. Taken
  // targets are never stored as far.
  localparam region_e FALLS = REGION_FAR;

  // Targets of branches and jumps alike use the jump slot's 8 MiB regions.
  // A jal to code more than one 8 KiB region away then stays out of the uBTB.
  typedef struct packed {
    logic [NLP_TAG_W-1:0] tag;
    offset_t              offset;
    logic                 is_rvc;
    logic                 br_before;
    logic                 taken_is_br;
    logic [JMP_LOW_W-1:0] target_low;
    region_e              region;
  } nlp_entry_t;

  // Keep the entries packed so that synthesis builds them from flops. The
  // table has two read ports, so it stays out of a RAM despite its size.
  nlp_entry_t [NLP_ENTRIES-1:0] entries_q;
  logic       [NLP_ENTRIES-1:0] valid_q;
  logic       [NLP_ENTRIES-1:0] useful_q;

  nlp_entry_t                   lookup;
  logic       [NLP_INDEX_W-1:0] train_index;
  nlp_entry_t                   current;
  nlp_entry_t                   wanted;
  logic                         current_match;
  logic                         write_entry;
  logic                         clear_valid;
  logic                         set_useful;
  logic                         clear_useful;

  // Lookup
  assign lookup = entries_q[nlp_index(s1_pc)];
  assign s1_hit = valid_q[nlp_index(s1_pc)] && lookup.tag == nlp_tag(s1_pc);

  always_comb begin
    block_end_t fall_through;
    fall_through = block_end_t'(lookup.offset);
    if (lookup.offset == '0) fall_through = block_end_t'(BLOCK_PARCELS);
    s1_pred = '0;
    s1_pred.start_pc = s1_pc;
    if (lookup.region == FALLS) begin
      s1_pred.fall_through = fall_through;
      s1_pred.next_pc = fall_through_pc(s1_pc, s1_bases.line_next, fall_through);
    end else begin
      s1_pred.taken = 1'b1;
      s1_pred.taken_offset = lookup.offset;
      s1_pred.taken_is_rvc = lookup.is_rvc;
      s1_pred.fall_through = block_end_t'(BLOCK_PARCELS);
      s1_pred.next_pc = jmp_target(s1_pc, s1_bases, lookup.target_low, lookup.region);
    end

    s1_shift = '0;
    s1_shift.count = {1'b0, lookup.br_before} + {1'b0, lookup.taken_is_br};
    s1_shift.first = !lookup.br_before && lookup.taken_is_br;
    s1_shift.second = lookup.br_before && lookup.taken_is_br && lookup.region != FALLS;
  end

  // Training
  assign train_index = nlp_index(train_pc);
  assign current = entries_q[train_index];
  assign current_match = valid_q[train_index] && current.tag == nlp_tag(train_pc);

  always_comb begin
    if (train_taken) begin
      wanted = '{
          tag: nlp_tag(train_pc),
          offset: train_offset,
          is_rvc: train_is_rvc,
          br_before: train_br_before,
          taken_is_br: train_taken_is_br,
          target_low: train_target_low,
          region: train_region
      };
    end else begin
      wanted = '{
          tag: nlp_tag(train_pc),
          offset: train_fall_through,
          is_rvc: 1'b0,
          br_before: 1'b1,
          taken_is_br: train_two_br,
          target_low: '0,
          region: FALLS
      };
    end
  end

  // A taken block that collides with a useful entry of another block goes to
  // the uBTB and takes the incumbent's useful bit, so an entry that is not
  // used again before the next collision is replaced. New entries start
  // useful, or two blocks that alternate would replace each other forever.
  always_comb begin
    write_entry  = 1'b0;
    clear_valid  = 1'b0;
    set_useful   = 1'b0;
    clear_useful = 1'b0;
    train_alloc  = 1'b0;
    if (train_valid) begin
      if (train_taken ? wanted.region == REGION_FAR : !train_fall_valid) begin
        clear_valid = current_match;
        train_alloc = train_taken && !train_ubtb_hit;
      end else if (current_match && current == wanted) begin
        set_useful = 1'b1;
      end else if (current_match || !valid_q[train_index] || !useful_q[train_index]) begin
        write_entry = 1'b1;
      end else begin
        clear_useful = 1'b1;
        train_alloc  = train_taken && !train_ubtb_hit;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      useful_q <= '0;
    end else begin
      if (write_entry) valid_q[train_index] <= 1'b1;
      if (clear_valid) valid_q[train_index] <= 1'b0;
      if (write_entry || set_useful) useful_q[train_index] <= 1'b1;
      if (clear_useful) useful_q[train_index] <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NLP_ENTRIES; e++) begin
      if (write_entry && train_index == NLP_INDEX_W'(e)) begin
        entries_q[e] <= wanted;
      end
    end
  end

endmodule
