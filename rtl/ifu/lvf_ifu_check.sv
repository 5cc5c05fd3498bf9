// Check stage

module lvf_ifu_check
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    // Block in F5
    input vaddr_t                          start_pc,
    input pc_upper_t                       upper_inc,
    input logic                            skip,
    input logic                            fault_block,
    input parcel_chk_t [BLOCK_PARCELS-1:0] chk,
    input vaddr_t      [BLOCK_PARCELS-1:0] target,
    // Only the end and next PC of the prediction are checked
    /* verilator lint_off UNUSEDSIGNAL */
    input block_pred_t                     pred,
    /* verilator lint_on UNUSEDSIGNAL */
    input vaddr_t                          ras_top,

    // Parcels kept
    output logic [BLOCK_PARCELS-1:0] keep_parcels,

    // Writeback
    output pd_block_t                         pd,
    output logic          [BLOCK_PARCELS-1:0] op_valid,
    output logic                              redirect,
    output ifu_redirect_e                     reason,
    output offset_t                           last_offset,
    output logic                              taken,
    output vaddr_t                            redirect_target,
    output logic                              false_hit,

    // Spill into the next block
    output logic spill
);

  localparam int unsigned P = BLOCK_PARCELS;

  typedef enum logic [3:0] {
    END_NONE,
    END_FAULT,
    END_MISSED_JAL,
    END_INDIRECT,
    END_MISSED_RET,
    END_TAKEN_OK,
    END_BAD_TARGET,
    END_FALSE_HIT,
    END_PAIR_HIT,
    END_CUT
  } end_kind_e;

  // Return a one-hot of the lowest set bit
  function automatic logic [P-1:0] first_one(logic [P-1:0] bits);
    logic [P-1:0] below;
    for (int p = 0; p < P; p++) begin
      below[p] = |(bits & ((P'(1) << p) - P'(1)));
    end
    return bits & ~below;
  endfunction

  // Return a one-hot of the highest set bit
  function automatic logic [P-1:0] last_one(logic [P-1:0] bits);
    logic [P-1:0] above;
    for (int p = 0; p < P; p++) begin
      above[p] = |(bits & ~((P'(2) << p) - P'(1)));
    end
    return bits & ~above;
  endfunction

  function automatic offset_t encode(logic [P-1:0] one_hot);
    offset_t index;
    index = '0;
    for (int p = 0; p < P; p++) begin
      index |= one_hot[p] ? offset_t'(p) : '0;
    end
    return index;
  endfunction

  // Per-parcel classes
  logic [P-1:0] start;
  logic [P-1:0] op_first;
  logic [P-1:0] rvc;
  logic [P-1:0] exc;
  logic [P-1:0] is_jal;
  logic [P-1:0] is_jalr;
  logic [P-1:0] is_ret;
  logic [P-1:0] is_direct;
  logic [P-1:0] is_cfi;
  logic [P-1:0][END_W-1:0] op_end;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      start[p]     = chk[p].start;
      op_first[p]  = chk[p].op_first;
      rvc[p]       = chk[p].is_rvc;
      exc[p]       = chk[p].start && chk[p].exc;
      is_jal[p]    = chk[p].start && chk[p].cfi_kind == CFI_JAL;
      is_jalr[p]   = chk[p].start && chk[p].cfi_kind == CFI_JALR;
      is_ret[p]    = is_jalr[p] && chk[p].is_ret;
      is_direct[p] = chk[p].start && (chk[p].cfi_kind == CFI_JAL || chk[p].cfi_kind == CFI_BRANCH);
      is_cfi[p]    = chk[p].start && chk[p].cfi_kind != CFI_NONE;
      op_end[p]    = END_W'(p) + (chk[p].is_rvc ? END_W'(1) : END_W'(2));
    end
  end

  // Mark the second instruction of each fused pair
  logic [P-1:0] pair_second;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      pair_second[p] = start[p] && !op_first[p];
    end
  end

  // Decode the prediction. A pair is one op for the block end, so its second instruction is
  // within the end whenever its first one is, and a taken offset on its first instruction
  // moves to the second one.
  logic [P-1:0] taken_hot;
  logic [P-1:0] in_bound;
  logic [P-1:0] pred_bound;
  logic [P-1:0] taken_at;
  logic [P-1:0] taken_op;
  logic [P-1:0] pair_taken;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      taken_hot[p] = pred.taken && pred.taken_offset == offset_t'(p);
      pred_bound[p] = pred.taken ? offset_t'(p) <= pred.taken_offset :
          END_W'(p) < pred.fall_through;
    end
    for (int p = 0; p < P; p++) begin
      taken_at[p] = start[p] && (taken_hot[p] || (p < P - 1 && !rvc[p] && taken_hot[(p+1)%P]));
    end
    for (int p = 0; p < P; p++) begin
      logic first_in;
      logic first_taken;
      first_in = 1'b0;
      first_taken = 1'b0;
      if (p >= 1 && start[(p+P-1)%P] && rvc[(p+P-1)%P]) begin
        first_in = pred_bound[(p+P-1)%P];
        first_taken = taken_at[(p+P-1)%P];
      end
      if (p >= 2 && start[(p+P-2)%P] && !rvc[(p+P-2)%P]) begin
        first_in = pred_bound[(p+P-2)%P];
        first_taken = taken_at[(p+P-2)%P];
      end
      in_bound[p]   = pred_bound[p] || (pair_second[p] && first_in);
      pair_taken[p] = pair_second[p] && first_taken;
    end
    for (int p = 0; p < P; p++) begin
      logic pair_first;
      pair_first = 1'b0;
      if (p < P - 1 && rvc[p] && pair_second[(p+1)%P]) pair_first = 1'b1;
      if (p < P - 2 && !rvc[p] && pair_second[(p+2)%P]) pair_first = 1'b1;
      taken_op[p] = (taken_at[p] && !(start[p] && pair_first)) || pair_taken[p];
    end
  end

  // Compare a predicted-taken direct target
  vaddr_t taken_target;
  logic   taken_is_cfi;
  logic   taken_is_direct;
  logic   target_wrong;

  always_comb begin
    taken_target = '0;
    for (int p = 0; p < P; p++) begin
      taken_target |= taken_hot[p] ? target[p] : '0;
    end
  end

  assign taken_is_cfi    = |(taken_hot & is_cfi);
  assign taken_is_direct = |(taken_hot & is_direct);
  assign target_wrong    = taken_target != pred.next_pc;

  // Find the first stop. A pair's jalr past the predicted end is no stop, so the end is cut.
  logic [P-1:0] stop_fault;
  logic [P-1:0] stop_jal;
  logic [P-1:0] stop_jalr;
  logic [P-1:0] stop;
  logic [P-1:0] first_stop;
  logic [P-1:0] candidates;
  logic [P-1:0] last_candidate;
  logic         has_stop;
  logic         has_candidate;

  assign stop_fault     = exc;
  assign stop_jal       = is_jal & ~taken_hot;
  assign stop_jalr      = is_jalr & ~taken_hot & pred_bound;
  assign stop           = in_bound & (stop_fault | stop_jal | stop_jalr | taken_op);
  assign first_stop     = first_one(stop);
  assign candidates     = in_bound & start;
  assign last_candidate = last_one(candidates);
  assign has_stop       = |stop;
  assign has_candidate  = |candidates;

  // End of the block from the prediction alone
  logic       [P-1:0] last_hot;
  logic               last_any;
  end_kind_e          last_kind;
  block_end_t         base_end;
  block_end_t         cand_end;
  logic               cut;

  assign base_end = skip ? END_W'(1) : END_W'(0);

  always_comb begin
    cand_end = has_candidate ? '0 : base_end;
    for (int p = 0; p < P; p++) begin
      cand_end |= last_candidate[p] ? op_end[p] : '0;
    end
  end

  assign cut = cand_end != pred.fall_through &&
      !(pred.fall_through == END_W'(BLOCK_PARCELS) && cand_end == END_W'(WINDOW_PARCELS));

  always_comb begin
    last_hot = last_candidate;
    last_any = has_candidate;
    if (has_stop) begin
      last_hot = first_stop;
      last_any = 1'b1;
      if (|(first_stop & stop_fault)) begin
        last_kind = END_FAULT;
      end else if (|(first_stop & pair_taken)) begin
        last_kind = END_PAIR_HIT;
      end else if (|(first_stop & stop_jal)) begin
        last_kind = END_MISSED_JAL;
      end else if (|(first_stop & stop_jalr & is_ret)) begin
        last_kind = END_MISSED_RET;
      end else if (|(first_stop & stop_jalr)) begin
        last_kind = END_INDIRECT;
      end else if (!taken_is_cfi) begin
        last_kind = END_FALSE_HIT;
      end else if (taken_is_direct && target_wrong) begin
        last_kind = END_BAD_TARGET;
      end else begin
        last_kind = END_TAKEN_OK;
      end
    end else if (pred.taken) begin
      last_kind = END_FALSE_HIT;
    end else if (cut) begin
      last_kind = END_CUT;
    end else begin
      last_kind = END_NONE;
    end

    // The one op of a faulting redirect target stays whatever the prediction says
    if (fault_block) begin
      last_hot  = P'(1);
      last_any  = 1'b1;
      last_kind = END_FAULT;
    end
  end

  assign last_offset = last_any ? encode(last_hot) : '0;

  // Redirect. The PC after each instruction is summed ahead, off the path of the end search.
  logic   [P-1:0][5:0] after_low;
  logic   [  5:0]      base_low;
  logic   [  5:0]      last_low;
  vaddr_t              last_target;
  vaddr_t              seq_target;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      after_low[p] = {1'b0, start_pc[5:1]} + 6'(op_end[p]);
    end
    base_low = {1'b0, start_pc[5:1]} + 6'(base_end);
  end

  always_comb begin
    last_low    = last_any ? '0 : base_low;
    last_target = '0;
    for (int p = 0; p < P; p++) begin
      last_low |= last_hot[p] ? after_low[p] : '0;
      last_target |= last_hot[p] ? target[p] : '0;
    end
  end

  always_comb begin
    seq_target      = start_pc;
    seq_target[5:1] = last_low[4:0];
    if (last_low[5]) begin
      seq_target[VADDR_W-1:6] = upper_inc;
    end
  end

  always_comb begin
    redirect        = 1'b1;
    taken           = 1'b0;
    false_hit       = 1'b0;
    reason          = IFU_RD_FALSE_HIT;
    redirect_target = seq_target;
    case (last_kind)
      END_MISSED_JAL: begin
        reason          = IFU_RD_MISSED_JAL;
        taken           = 1'b1;
        redirect_target = last_target;
      end
      END_BAD_TARGET: begin
        reason          = IFU_RD_BAD_TARGET;
        taken           = 1'b1;
        redirect_target = last_target;
      end
      END_MISSED_RET: begin
        reason          = IFU_RD_MISSED_RET;
        taken           = 1'b1;
        redirect_target = ras_top;
      end
      END_FALSE_HIT, END_PAIR_HIT: begin
        reason    = IFU_RD_FALSE_HIT;
        false_hit = 1'b1;
      end
      END_CUT: begin
        reason    = IFU_RD_CUT_END;
        false_hit = 1'b1;
      end
      default: redirect = 1'b0;
    endcase
  end

  // Parcels and lanes kept
  logic [P-1:0] keep;

  always_comb begin
    for (int p = 0; p < P; p++) begin
      keep[p] = last_any && |(last_hot & ~((P'(1) << p) - P'(1)));
    end
  end

  assign op_valid = keep & op_first;

  assign keep_parcels = keep;

  // Predecode results of the kept instructions
  always_comb begin
    pd = '0;
    for (int p = 0; p < P; p++) begin
      logic kept;
      kept             = keep[p] && start[p];
      pd.op_start[p]   = kept;
      pd.is_rvc[p]     = kept && rvc[p];
      pd.cfi_kind[p]   = kept ? chk[p].cfi_kind : CFI_NONE;
      pd.is_call[p]    = kept && chk[p].is_call;
      pd.is_ret[p]     = kept && chk[p].is_ret;
      pd.fused_jump[p] = kept && chk[p].fused_jump && !last_hot[p];
    end
    pd.jal_valid  = |(last_hot & is_jal & ~exc);
    pd.jal_offset = last_offset;
    pd.jal_target = last_target;
  end

  // A not-taken block that ends on parcel 16 with a 4-byte instruction at 15 spills
  assign spill = !pred.taken && pred.fall_through == END_W'(BLOCK_PARCELS) &&
      chk[P-1].start && !chk[P-1].is_rvc;

endmodule
