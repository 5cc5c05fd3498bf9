// FTQ proof harness

module lvf_ftq_formal
  import lvf_pkg::*;
  import lvf_bpu_pkg::*;
#(
    parameter int unsigned ENTRIES = 8
) (
    input logic clk,
    input logic rst_n,

    // BPU
    input logic          enq_valid,
    input block_pred_t   enq_pred,
    input bpu_snapshot_t enq_snapshot,
    input logic          s2_valid,
    input logic          s2_override,
    input ftq_ptr_t      s2_ptr,
    input block_pred_t   s2_pred,
    input ftb_entry_t    s2_ftb_entry,
    input logic          s3_valid,
    input logic          s3_override,
    input ftq_ptr_t      s3_ptr,
    input block_pred_t   s3_pred,
    input ftb_entry_t    s3_ftb_entry,
    input bpu_meta_t     s3_meta,

    // IFU
    input logic                     req_ready,
    input ftq_ptr_t                 chk_ptr,
    input logic                     wb_valid,
    input ftq_ptr_t                 wb_ptr,
    input pd_block_t                wb_pd,
    input logic [BLOCK_PARCELS-1:0] wb_op_valid,
    input logic                     wb_redirect,
    input ifu_redirect_e            wb_reason,
    input offset_t                  wb_offset,
    input logic                     wb_taken,
    input vaddr_t                   wb_target,
    input logic                     wb_false_hit,
    input logic                     pf_req_ready,

    // Back end and commit unit
    input logic                                      head_consume,
    input be_redirect_t                              be_redirect,
    input logic     [COMMIT_LANES-1:0]               cm_valid,
    input ftq_ptr_t [COMMIT_LANES-1:0]               cm_ptr,
    input offset_t  [COMMIT_LANES-1:0]               cm_offset,
    input logic     [PC_READ_PORTS-1:0][FTQ_IDX_W-1:0] pcr_idx
);

  lvf_bpu_ftq_if    bpu ();
  lvf_ftq_ifu_if    ifu ();
  lvf_ftq_commit_if commit ();

  // Drive the BPU side
  assign bpu.enq_valid    = enq_valid;
  assign bpu.enq_pred     = enq_pred;
  assign bpu.enq_snapshot = enq_snapshot;
  assign bpu.s2_valid     = s2_valid;
  assign bpu.s2_override  = s2_override;
  assign bpu.s2_ptr       = s2_ptr;
  assign bpu.s2_pred      = s2_pred;
  assign bpu.s2_ftb_entry = s2_ftb_entry;
  assign bpu.s3_valid     = s3_valid;
  assign bpu.s3_override  = s3_override;
  assign bpu.s3_ptr       = s3_ptr;
  assign bpu.s3_pred      = s3_pred;
  assign bpu.s3_ftb_entry = s3_ftb_entry;
  assign bpu.s3_meta      = s3_meta;

  // Drive the IFU side
  assign ifu.req_ready    = req_ready;
  assign ifu.chk_ptr      = chk_ptr;
  assign ifu.wb_valid     = wb_valid;
  assign ifu.wb_ptr       = wb_ptr;
  assign ifu.wb_pd        = wb_pd;
  assign ifu.wb_op_valid  = wb_op_valid;
  assign ifu.wb_redirect  = wb_redirect;
  assign ifu.wb_reason    = wb_reason;
  assign ifu.wb_offset    = wb_offset;
  assign ifu.wb_taken     = wb_taken;
  assign ifu.wb_target    = wb_target;
  assign ifu.wb_false_hit = wb_false_hit;

  assign commit.head_consume = head_consume;

  // The data outputs are left open, so the proof drops the logic that
  // only feeds them.
  /* verilator lint_off PINCONNECTEMPTY */
  lvf_ftq #(
      .ENTRIES(ENTRIES)
  ) u_ftq (
      .clk             (clk),
      .rst_n           (rst_n),
      .bpu             (bpu),
      .ifu             (ifu),
      .commit          (commit),
      .be_redirect     (be_redirect),
      .cm_valid        (cm_valid),
      .cm_ptr          (cm_ptr),
      .cm_offset       (cm_offset),
      .pcr_idx         (pcr_idx),
      .pcr_start_pc    (),
      .pcr_taken_valid (),
      .pcr_taken_offset(),
      .pcr_next_pc     (),
      .pf_req_valid    (),
      .pf_req_ready    (pf_req_ready),
      .pf_req_ptr      (),
      .pf_req_start_pc ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start every trace in reset, because the pointers and state flops have
  // no other defined value
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
