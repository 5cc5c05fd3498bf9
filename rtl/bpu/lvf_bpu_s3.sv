// BPU s3 resolution

module lvf_bpu_s3
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_ras_pkg::*;
  import lvf_ittage_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           cfg_ras,
    input  logic                           cfg_ittage,
    input  logic                           kill,
    input  logic                           s2_valid,
    input  vaddr_t                         s2_pc,
    input  ftq_ptr_t                       s2_ptr,
    input  line_next_t                     s2_line_next,
    input  block_pred_t                    s2_pred,
    input  hist_shift_t                    s2_shift,
    input  ftb_entry_t                     s2_ftb_entry,
    input  bpu_meta_t                      s2_meta,
    input  logic                     [1:0] s3_taken,
    input  lvf_tage_pkg::tage_meta_t       s3_tage_meta,
    input  lvf_tage_pkg::sc_meta_t         s3_sc_meta,
    input  local_meta_t                    s3_local_meta,
    input  vaddr_t                         s3_ras_top,
    input  ittage_provider_t               s3_ittage,
    output logic                           s3_valid,
    output logic                           s3_override,
    output ftq_ptr_t                       s3_ptr,
    output block_pred_t                    s3_pred,
    output hist_shift_t                    s3_shift,
    output ftb_entry_t                     s3_ftb_entry,
    output bpu_meta_t                      s3_meta,
    output ras_action_t                    s3_ras_action
);

  // s2: the block's prediction for each pair of slot directions
  block_pred_t [3:0] s2_choice_pred;
  hist_shift_t [3:0] s2_choice_shift;
  logic        [3:0] s2_choice_push;
  logic        [3:0] s2_choice_pop;
  logic        [3:0] s2_choice_indirect;
  vaddr_t            s2_return;

  // s3
  logic              s3_valid_q;
  ftq_ptr_t          s3_ptr_q;
  block_pred_t       s3_prev_pred_q;
  ftb_entry_t        s3_ftb_entry_q;
  bpu_meta_t         s3_meta_q;
  block_pred_t [3:0] s3_choice_pred_q;
  hist_shift_t [3:0] s3_choice_shift_q;
  hist_shift_t       s3_prev_shift_q;
  logic        [3:0] s3_choice_push_q;
  logic        [3:0] s3_choice_pop_q;
  logic        [3:0] s3_choice_indirect_q;
  vaddr_t            s3_return_q;
  logic              s3_entry_valid;
  logic        [3:0] s3_choice_differs;
  logic        [3:0] s3_choice_kept;
  block_pred_t       s3_dir_pred;

  // Build the four outcomes of the s3 directions a cycle early, with their
  // return stack actions. The directions arrive from TAGE-SC and the local
  // predictor at the start of s3, so s3 only compares registers and selects,
  // which keeps the entry decode off the override. An entry that is not
  // valid leaves the s2 prediction in place, and its outcomes are not read.
  always_comb begin
    for (int unsigned choice = 0; choice < 4; choice++) begin
      // Every outcome pushes the same address, formed once below
      // verilator lint_off UNUSEDSIGNAL
      ras_action_t action;
      // verilator lint_on UNUSEDSIGNAL
      s2_choice_pred[choice] = entry_pred(s2_pc, s2_line_next, s2_ftb_entry, 2'(choice));
      s2_choice_shift[choice] = entry_shift(s2_ftb_entry, 2'(choice));
      action = ras_block_action(s2_choice_pred[choice], s2_ftb_entry, s2_pc, s2_line_next);
      s2_choice_push[choice] = action.push;
      s2_choice_pop[choice] = action.pop;
      s2_choice_indirect[choice] = s2_choice_pred[choice].taken && s2_ftb_entry.slot[1].valid &&
          s2_ftb_entry.slot[1].kind == CFI_JALR && !s2_ftb_entry.slot[1].is_ret &&
          s2_choice_pred[choice].taken_offset == s2_ftb_entry.slot[1].offset;
    end
    s2_return = ras_block_action(s2_choice_pred[0], s2_ftb_entry, s2_pc, s2_line_next).addr;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s3_valid_q <= 1'b0;
    end else begin
      s3_valid_q <= s2_valid && !kill;
    end
  end

  always_ff @(posedge clk) begin
    s3_ptr_q             <= s2_ptr;
    s3_prev_pred_q       <= s2_pred;
    s3_prev_shift_q      <= s2_shift;
    s3_ftb_entry_q       <= s2_ftb_entry;
    s3_meta_q            <= s2_meta;
    s3_choice_pred_q     <= s2_choice_pred;
    s3_choice_shift_q    <= s2_choice_shift;
    s3_choice_push_q     <= s2_choice_push;
    s3_choice_pop_q      <= s2_choice_pop;
    s3_choice_indirect_q <= s2_choice_indirect;
    s3_return_q          <= s2_return;
  end

  // s3 direction: the outcome of the TAGE-SC and local directions
  assign s3_entry_valid = s3_ftb_entry_q.valid;
  assign s3_dir_pred = s3_entry_valid ? s3_choice_pred_q[s3_taken] : s3_prev_pred_q;
  assign s3_shift = s3_entry_valid ? s3_choice_shift_q[s3_taken] : s3_prev_shift_q;

  // s3 targets: the return stack, then ITTAGE for other indirect jumps
  logic s3_indirect;
  logic s3_ittage_use;

  always_comb begin
    s3_ras_action.push = s3_choice_push_q[s3_taken];
    s3_ras_action.pop = s3_choice_pop_q[s3_taken];
    s3_ras_action.addr = s3_return_q;
    s3_indirect = s3_choice_indirect_q[s3_taken];
    s3_ittage_use = cfg_ittage && s3_indirect && s3_ittage.table_id != '0;
    s3_pred = s3_dir_pred;
    if (cfg_ras && s3_ras_action.pop) begin
      s3_pred.next_pc = s3_ras_top;
    end else if (s3_ittage_use) begin
      s3_pred.next_pc = {s3_ittage.target, 1'b0};
    end
  end

  always_comb begin
    ittage_meta_t ittage_meta;
    ittage_meta.used = s3_ittage_use;
    ittage_meta.target = s3_ittage.target;
    ittage_meta.ctr = s3_ittage.ctr;
    ittage_meta.table_id = s3_ittage.table_id;
    s3_meta = s3_meta_q;
    s3_meta.tage_meta = s3_tage_meta;
    s3_meta.sc_meta = s3_sc_meta;
    s3_meta.ittage_meta = ittage_meta;
    s3_meta.local_meta = s3_local_meta;
  end

  // Compare each outcome and target from registers beside the direction, as
  // at s2
  always_comb begin
    for (int unsigned choice = 0; choice < 4; choice++) begin
      s3_choice_differs[choice] = s3_entry_valid && pred_differs(
          s3_choice_pred_q[choice], s3_choice_shift_q[choice], s3_prev_pred_q, s3_prev_shift_q);
      s3_choice_kept[choice] = s3_entry_valid && pred_differs(
        same_next_pc(
          s3_choice_pred_q[choice], s3_prev_pred_q
        ),
        s3_choice_shift_q[choice],
        s3_prev_pred_q,
        s3_prev_shift_q
      );
    end
  end

  logic s3_ret_use;
  logic s3_differs_dir;
  logic s3_differs_ret;
  logic s3_differs_ittage;
  logic s3_differs_kept;

  assign s3_ret_use = cfg_ras && s3_ras_action.pop;
  assign s3_differs_dir = s3_choice_differs[s3_taken];
  assign s3_differs_kept = s3_choice_kept[s3_taken];
  assign s3_differs_ret = s3_differs_kept || s3_ras_top != s3_prev_pred_q.next_pc;
  assign s3_differs_ittage = s3_differs_kept ||
      s3_ittage.target != s3_prev_pred_q.next_pc[VADDR_W-1:1];

  always_comb begin
    if (s3_ret_use) s3_override = s3_valid_q && s3_differs_ret;
    else if (s3_ittage_use) s3_override = s3_valid_q && s3_differs_ittage;
    else s3_override = s3_valid_q && s3_differs_dir;
  end

  assign s3_valid     = s3_valid_q;
  assign s3_ptr       = s3_ptr_q;
  assign s3_ftb_entry = s3_ftb_entry_q;


endmodule
