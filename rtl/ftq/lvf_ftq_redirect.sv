// FTQ redirect datapath, flush and restart

module lvf_ftq_redirect
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Winning redirect this cycle
    input redirect_kind_e            be_kind,
    input ftq_ptr_t                  be_ptr,
    input offset_t                   be_offset,
    input logic           [XLEN-1:0] be_target,
    input logic                      be_taken,
    input priv_e                     be_priv,
    input satp_mode_e                be_satp_mode,
    input logic                      be_valid,
    input logic                      be_fire,
    input logic                      be_flush_fire,
    input logic                      ifu_redirect_fire,
    input ftq_ptr_t                  redirect_ptr,

    // IFU redirect fields of the writeback
    input offset_t   wb_offset,
    input logic      wb_taken,
    input vaddr_t    wb_target,
    // Op starts and jal fields are not needed for recovery
    /* verilator lint_off UNUSEDSIGNAL */
    input pd_block_t wb_pd,
    /* verilator lint_on UNUSEDSIGNAL */

    // Rows of the redirected entry
    /* verilator lint_off UNUSEDSIGNAL */
    input pd_block_t     pd_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input block_pred_t   pred_row,
    input vaddr_t        be_start_pc,
    input vaddr_t        wb_start_pc,
    input bpu_snapshot_t snapshot_row,

    // Winning override this cycle, and the stage that would win it
    input logic     override_fire,
    input ftq_ptr_t override_ptr,

    // Entry update
    output block_pred_t                     redirect_pred,
    output logic        [BLOCK_PARCELS-1:0] keep,
    output logic        [BLOCK_PARCELS-1:0] mispredict,
    output logic                            resolved_taken,
    output offset_t                         resolved_offset,
    output vaddr_t                          resolved_target,

    // Fetch flush in this cycle and BPU restart in the next
    output fetch_flush_t flush,
    output bpu_restart_t restart
);

  localparam int unsigned FUSED_OFFSET_MAX = BLOCK_PARCELS - 3;

  // Select the redirect source
  logic      [BLOCK_PARCELS-1:0] pd_is_rvc;
  cfi_kind_e [BLOCK_PARCELS-1:0] pd_cfi_kind;
  logic      [BLOCK_PARCELS-1:0] pd_is_call;
  logic      [BLOCK_PARCELS-1:0] pd_is_ret;
  offset_t                       op_offset;
  logic                          is_mispredict;
  logic                          taken;
  vaddr_t                        target;

  always_comb begin
    if (be_valid) begin
      pd_is_rvc     = pd_row.is_rvc;
      pd_cfi_kind   = pd_row.cfi_kind;
      pd_is_call    = pd_row.is_call;
      pd_is_ret     = pd_row.is_ret;
      op_offset     = be_offset;
      is_mispredict = be_kind == REDIRECT_MISPREDICT;
      taken         = be_kind == REDIRECT_MISPREDICT && be_taken;
      target        = be_target[VADDR_W-1:0];
    end else begin
      pd_is_rvc     = wb_pd.is_rvc;
      pd_cfi_kind   = wb_pd.cfi_kind;
      pd_is_call    = wb_pd.is_call;
      pd_is_ret     = wb_pd.is_ret;
      op_offset     = wb_offset;
      is_mispredict = 1'b1;
      taken         = wb_taken;
      target        = wb_target;
    end
  end

  // Map a fused auipc and jalr to the jump two parcels on. Both candidate
  // offsets are looked up side by side and the fused flag selects at the end.
  logic    be_fused;
  logic    wb_fused;
  logic    fused;
  offset_t jump_offset;
  offset_t cfi_offset;

  assign be_fused = be_kind == REDIRECT_MISPREDICT && pd_row.fused_jump[be_offset] &&
      be_offset <= offset_t'(FUSED_OFFSET_MAX);
  assign wb_fused = wb_pd.fused_jump[wb_offset] && wb_offset <= offset_t'(FUSED_OFFSET_MAX);

  assign jump_offset = op_offset + offset_t'(2);
  assign fused = be_valid ? be_fused : wb_fused;
  assign cfi_offset = fused ? jump_offset : op_offset;

  // Keep the ops up to the redirected op, or before a flushed one. The
  // parcels of a fused jump after its first offset never hold a valid op, so
  // the mask needs no predecode lookup.
  always_comb begin
    for (int k = 0; k < BLOCK_PARCELS; k++) begin
      keep[k] = is_mispredict ? (offset_t'(k) <= op_offset) : (offset_t'(k) < op_offset);
    end
  end

  // Update the end of the prediction
  logic       rvc_at_op;
  logic       rvc_at_jump;
  block_end_t end_at_op;
  block_end_t end_at_jump;
  logic       cfi_is_rvc;
  block_end_t op_end;

  assign rvc_at_op = pd_is_rvc[op_offset];
  assign rvc_at_jump = pd_is_rvc[jump_offset];
  assign end_at_op = block_end_t'(op_offset) + (rvc_at_op ? block_end_t'(1) : block_end_t'(2));
  assign end_at_jump = block_end_t'(jump_offset) + (rvc_at_jump ? block_end_t'(1) : block_end_t'(2));
  assign cfi_is_rvc = fused ? rvc_at_jump : rvc_at_op;
  assign op_end = fused ? end_at_jump : end_at_op;

  always_comb begin
    redirect_pred              = pred_row;
    redirect_pred.next_pc      = target;
    redirect_pred.taken        = taken;
    redirect_pred.taken_offset = cfi_offset;
    redirect_pred.taken_is_rvc = cfi_is_rvc;
    redirect_pred.fall_through = is_mispredict ? op_end : block_end_t'(op_offset);
  end

  // Resolution. The op's one-hot offset is decoded beside the fused lookup
  // and shifted to the jump after it, so no decode waits for cfi_offset.
  logic [BLOCK_PARCELS-1:0] op_select;

  always_comb begin
    op_select = '0;
    op_select[op_offset] = 1'b1;
  end

  assign mispredict = !is_mispredict ? '0 : fused ? (op_select << 2) : op_select;

  assign resolved_taken = taken;
  assign resolved_offset = redirect_pred.taken_offset;
  assign resolved_target = target;

  // Check the 64-bit target against the new context
  logic translated;
  logic target_canonical;

  assign translated = (be_priv == PRIV_U || be_priv == PRIV_S) &&
      (be_satp_mode == SATP_SV39 || be_satp_mode == SATP_SV48);

  always_comb begin
    if (!translated) begin
      target_canonical = be_target[63:48] == '0;
    end else if (be_satp_mode == SATP_SV39) begin
      target_canonical = &be_target[63:38] || ~|be_target[63:38];
    end else begin
      target_canonical = &be_target[63:47] || ~|be_target[63:47];
    end
  end

  // Flush the fetch side. The override entry does not wait for override_fire,
  // because the IFU compares the pointer before its request handshake, so it
  // is undefined while valid is low. The target always comes from the port,
  // which keeps the override's next PC off the fetch side's address paths.
  always_comb begin
    flush              = '0;
    flush.target       = be_target[VADDR_W-1:0];
    flush.target_cause = EXC_INST_ACCESS;
    if (be_flush_fire) begin
      flush.valid        = 1'b1;
      flush.backend      = 1'b1;
      flush.ptr          = be_ptr;
      flush.refetch      = 1'b1;
      flush.target_fault = !target_canonical;
      flush.target_cause = translated ? EXC_INST_PAGE : EXC_INST_ACCESS;
    end else if (rst_n) begin
      flush.valid = override_fire;
      flush.ptr   = override_ptr;
    end
  end

  // Add a byte step below 64 to a PC. The upper bits are incremented with a
  // log-depth prefix of their all-ones runs, so the carry does not ripple
  // through 44 bits after the 64:1 read of the start PC.
  localparam int unsigned STEP_W = OFFSET_W + 2;
  localparam int unsigned HIGH_W = VADDR_W - STEP_W;

  function automatic vaddr_t pc_plus(vaddr_t pc, logic [STEP_W-1:0] step);
    logic [  STEP_W:0] low;
    logic [HIGH_W-1:0] high;
    logic [HIGH_W-1:0] ones;
    logic [HIGH_W-1:0] ones_next;
    logic [HIGH_W-1:0] carry;
    low  = {1'b0, pc[STEP_W-1:0]} + {1'b0, step};
    high = pc[VADDR_W-1:STEP_W];
    ones = high;
    for (int span = 1; span < HIGH_W; span = span * 2) begin
      ones_next = ones;
      for (int b = span; b < HIGH_W; b++) begin
        ones_next[b] = ones[b] && ones[b-span];
      end
      ones = ones_next;
    end
    carry = {ones[HIGH_W-2:0], 1'b1} & {HIGH_W{low[STEP_W]}};
    return {high ^ carry, low[STEP_W-1:0]};
  endfunction

  // Add both candidate offsets to both start PCs, each read on its own port.
  // Each source picks with its own fused flag and be_valid picks last, because
  // be_valid arrives with the port and would otherwise steer the start PC
  // read ahead of the adders.
  logic   [OFFSET_W+1:0] be_step;
  logic   [OFFSET_W+1:0] wb_step;
  logic   [OFFSET_W+1:0] be_jump_step;
  logic   [OFFSET_W+1:0] wb_jump_step;
  vaddr_t                be_pc_at_op;
  vaddr_t                be_pc_at_jump;
  vaddr_t                wb_pc_at_op;
  vaddr_t                wb_pc_at_jump;
  vaddr_t                cfi_pc;

  assign be_step       = {1'b0, be_offset, 1'b0};
  assign wb_step       = {1'b0, wb_offset, 1'b0};
  assign be_jump_step  = be_step + (OFFSET_W + 2)'(4);
  assign wb_jump_step  = wb_step + (OFFSET_W + 2)'(4);
  assign be_pc_at_op   = pc_plus(be_start_pc, be_step);
  assign be_pc_at_jump = pc_plus(be_start_pc, be_jump_step);
  assign wb_pc_at_op   = pc_plus(wb_start_pc, wb_step);
  assign wb_pc_at_jump = pc_plus(wb_start_pc, wb_jump_step);

  vaddr_t be_cfi_pc;
  vaddr_t wb_cfi_pc;

  assign be_cfi_pc = be_fused ? be_pc_at_jump : be_pc_at_op;
  assign wb_cfi_pc = wb_fused ? wb_pc_at_jump : wb_pc_at_op;
  assign cfi_pc    = be_valid ? be_cfi_pc : wb_cfi_pc;

  // Look up the branch kind at both candidate offsets, as for the end of the
  // prediction, so that the fused flag picks at the end
  cfi_kind_e cfi_kind;
  logic      cfi_is_call;
  logic      cfi_is_ret;
  logic      cfi_valid;

  assign cfi_kind    = fused ? pd_cfi_kind[jump_offset] : pd_cfi_kind[op_offset];
  assign cfi_is_call = fused ? pd_is_call[jump_offset] : pd_is_call[op_offset];
  assign cfi_is_ret  = fused ? pd_is_ret[jump_offset] : pd_is_ret[op_offset];
  assign cfi_valid   = is_mispredict && cfi_kind != CFI_NONE;

  // Register the restart
  bpu_restart_t restart_next;
  bpu_restart_t restart_data;
  logic         restart_valid;

  always_comb begin
    restart_next             = '0;
    restart_next.valid       = 1'b1;
    restart_next.backend     = be_fire;
    restart_next.ptr         = redirect_ptr;
    restart_next.target      = target;
    restart_next.snapshot    = snapshot_row;
    restart_next.pred        = redirect_pred;
    restart_next.cfi_offset  = redirect_pred.taken_offset;
    restart_next.cfi_valid   = cfi_valid;
    restart_next.cfi_taken   = taken;
    restart_next.cfi_kind    = cfi_kind;
    restart_next.cfi_is_call = cfi_is_call;
    restart_next.cfi_is_ret  = cfi_is_ret;
    restart_next.cfi_is_rvc  = cfi_is_rvc;
    restart_next.cfi_pc      = cfi_pc;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      restart_valid <= 1'b0;
    end else begin
      restart_valid <= be_fire || ifu_redirect_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (be_fire || ifu_redirect_fire) begin
      restart_data <= restart_next;
    end
  end

  always_comb begin
    restart       = restart_data;
    restart.valid = restart_valid;
  end

endmodule
