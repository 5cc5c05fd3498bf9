// FTQ unit testbench

`ifndef LVF_FTQ_TB_ENTRIES
`define LVF_FTQ_TB_ENTRIES 64
`endif

module lvf_ftq_tb;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_ftq_tb_pkg::*;

  localparam int unsigned ENTRIES = `LVF_FTQ_TB_ENTRIES;
  localparam int unsigned ERROR_LIMIT = 20;
  localparam longint unsigned WATCHDOG_CYCLES = 300000;

  // Clock, reset and DUT

  logic clk;
  logic rst_n;

  lvf_bpu_ftq_if     bpu ();
  lvf_ftq_ifu_if     ifu ();
  lvf_ftq_commit_if  commit ();

  be_redirect_t         be_redirect;
  logic [7:0]           cm_valid;
  ftq_ptr_t [7:0]       cm_ptr;
  offset_t [7:0]        cm_offset;
  logic [3:0][5:0]      pcr_idx;
  vaddr_t [3:0]         pcr_start_pc;
  logic [3:0]           pcr_taken_valid;
  offset_t [3:0]        pcr_taken_offset;
  vaddr_t [3:0]         pcr_next_pc;
  logic                 pf_req_valid;
  logic                 pf_req_ready;
  ftq_ptr_t             pf_req_ptr;
  vaddr_t               pf_req_start_pc;

  lvf_ftq #(
      .ENTRIES(ENTRIES)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .bpu             (bpu.ftq),
      .ifu             (ifu.ftq),
      .commit          (commit.ftq),
      .be_redirect     (be_redirect),
      .cm_valid        (cm_valid),
      .cm_ptr          (cm_ptr),
      .cm_offset       (cm_offset),
      .pcr_idx         (pcr_idx),
      .pcr_start_pc    (pcr_start_pc),
      .pcr_taken_valid (pcr_taken_valid),
      .pcr_taken_offset(pcr_taken_offset),
      .pcr_next_pc     (pcr_next_pc),
      .pf_req_valid    (pf_req_valid),
      .pf_req_ready    (pf_req_ready),
      .pf_req_ptr      (pf_req_ptr),
      .pf_req_start_pc (pf_req_start_pc)
  );

  `include "lvf_tb_run.svh"

  // Test state and knobs

  tb_rng       rng;
  ftq_model    model;
  ftq_in_t     in_now;

  int unsigned enq_percent = 85;
  int unsigned s2_override_percent = 8;
  int unsigned s3_override_percent = 6;
  int unsigned s3_drop_percent = 0;
  int unsigned older_override_percent = 0;
  int unsigned req_ready_percent = 80;
  int unsigned pf_ready_percent = 60;
  int unsigned wb_percent = 70;
  int unsigned fast_wb_percent = 20;
  int unsigned ifu_redirect_percent = 8;
  int unsigned false_hit_percent = 5;
  int unsigned fused_percent = 15;
  int unsigned be_redirect_percent = 3;
  int unsigned flush_percent = 40;
  int unsigned flush_first_percent = 10;
  int unsigned noncanonical_percent = 10;
  int unsigned commit_percent = 70;
  int unsigned consume_percent = 80;
  int unsigned pcr_redirect_percent = 50;
  bit          bpu_stop = 1'b0;
  bit          force_be_youngest = 1'b0;
  bit          force_ifu_redirect = 1'b0;
  bit          scripted = 1'b0;

  // Cover counters
  int unsigned cover_redirect_full63;
  int unsigned cover_redirect_full64;
  int unsigned cover_ifu_redirect_full63;
  int unsigned cover_ifu_redirect_full64;
  int unsigned cover_reserve_taken;
  int unsigned cover_enq_blocked_full64;
  int unsigned cover_be_ifu_override;
  int unsigned cover_be_drops_wb;
  int unsigned cover_fused_mapped;
  int unsigned cover_pcr_redirect_cycle;
  int unsigned cover_empty_commit;
  int unsigned cover_target_fault;
  int unsigned cover_early_write;
  int unsigned cover_s3_over_s2;
  int unsigned cover_override;
  int unsigned cover_older_s2_override;
  int unsigned cover_older_s3_override;
  int unsigned cover_older_written_override;
  int unsigned cover_ifu_redirect;
  int unsigned cover_be_redirect;
  int unsigned cover_first_cycle_enq;
  int unsigned cover_redirect_back_to_back;
  int unsigned cover_override_writeback;
  int unsigned cover_head_unwritten;
  int unsigned cover_unwritten_consumed;

  // Random payloads

  function automatic logic [1023:0] random_bits();
    logic [1023:0] bits;
    for (int word = 0; word < 16; word++) bits[word*64+:64] = rng.next();
    return bits;
  endfunction

  function automatic vaddr_t random_pc();
    return vaddr_t'(rng.next()) & ~vaddr_t'(1);
  endfunction

  function automatic block_pred_t make_pred(vaddr_t start_pc);
    block_pred_t pred;
    pred = block_pred_t'(random_bits());
    pred.start_pc     = start_pc;
    pred.ftb_hit      = rng.chance(60);
    pred.taken        = rng.chance(45);
    pred.taken_offset = offset_t'(rng.below(16));
    pred.fall_through = pred.ftb_hit ? block_end_t'(rng.range(1, 16)) : block_end_t'(16);
    pred.next_pc      = pred.taken ? random_pc() : start_pc + vaddr_t'(2 * pred.fall_through);
    return pred;
  endfunction

  // Change the end and next PC of a prediction, keeping its start
  function automatic block_pred_t override_pred(block_pred_t old);
    block_pred_t pred;
    pred = make_pred(old.start_pc);
    if (pred.next_pc == old.next_pc) pred.next_pc = old.next_pc + vaddr_t'(2);
    return pred;
  endfunction

  // Predecode results with a random mix of 16- and 32-bit ops
  function automatic pd_block_t make_pd();
    pd_block_t pd;
    int unsigned parcel;
    pd = pd_block_t'(random_bits());
    pd.op_start   = '0;
    pd.is_rvc     = '0;
    pd.fused_jump = '0;
    pd.is_call    = '0;
    pd.is_ret     = '0;
    parcel = force_ifu_redirect ? 0 : rng.below(2);
    for (int k = 0; k < BLOCK_PARCELS; k++) pd.cfi_kind[k] = CFI_NONE;
    while (parcel < BLOCK_PARCELS) begin
      logic rvc;
      rvc = rng.chance(40);
      pd.op_start[parcel] = 1'b1;
      pd.is_rvc[parcel]   = rvc;
      if (rng.chance(25)) begin
        pd.cfi_kind[parcel] = cfi_kind_e'(rng.range(1, 3));
        pd.is_call[parcel]  = pd.cfi_kind[parcel] != CFI_BRANCH && rng.chance(30);
        pd.is_ret[parcel]   = pd.cfi_kind[parcel] == CFI_JALR && !pd.is_call[parcel] && rng.chance(40);
      end
      parcel += rvc ? 1 : 2;
    end
    for (int k = 0; k + 2 < BLOCK_PARCELS; k++) begin
      if (pd.op_start[k] && !pd.is_rvc[k] && pd.op_start[k+2] && rng.chance(fused_percent)) begin
        pd.fused_jump[k]      = 1'b1;
        pd.cfi_kind[k+2]      = CFI_JALR;
        pd.is_call[k+2]       = rng.chance(50);
      end
    end
    return pd;
  endfunction

  function automatic logic [XLEN-1:0] random_target(fetch_ctx_t ctx);
    logic [XLEN-1:0] target;
    target = {14'(0), random_pc()};
    if (ctx.priv != PRIV_M && ctx.satp_mode == SATP_SV39) target = {{26{target[38]}}, target[37:0]};
    else if (ctx.priv != PRIV_M && ctx.satp_mode == SATP_SV48) target = {{17{target[47]}}, target[46:0]};
    else target = {16'h0, target[47:0]};
    if (rng.chance(noncanonical_percent)) target[63 - rng.below(26)] ^= 1'b1;
    return target;
  endfunction

  function automatic fetch_ctx_t random_ctx();
    fetch_ctx_t ctx;
    ctx = fetch_ctx_t'(random_bits());
    unique case (rng.below(3))
      0: ctx.priv = PRIV_U;
      1: ctx.priv = PRIV_S;
      default: ctx.priv = PRIV_M;
    endcase
    unique case (rng.below(3))
      0: ctx.satp_mode = SATP_BARE;
      1: ctx.satp_mode = SATP_SV39;
      default: ctx.satp_mode = SATP_SV48;
    endcase
    return ctx;
  endfunction

  `include "lvf_ftq_agents.svh"
  `include "lvf_ftq_checks.svh"
  `include "lvf_ftq_tests.svh"

endmodule
