// Fetch target queue

module lvf_ftq #(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,
    lvf_bpu_ftq_if.ftq bpu,
    lvf_ftq_ifu_if.ftq ifu,
    lvf_ftq_commit_if.ftq commit,
    input lvf_pkg::be_redirect_t be_redirect,
    input logic [lvf_pkg::COMMIT_LANES-1:0] cm_valid,
    input lvf_pkg::ftq_ptr_t [lvf_pkg::COMMIT_LANES-1:0] cm_ptr,
    input lvf_pkg::offset_t [lvf_pkg::COMMIT_LANES-1:0] cm_offset,
    input logic [lvf_pkg::PC_READ_PORTS-1:0][lvf_pkg::FTQ_IDX_W-1:0] pcr_idx,
    output lvf_pkg::vaddr_t [lvf_pkg::PC_READ_PORTS-1:0] pcr_start_pc,
    output logic [lvf_pkg::PC_READ_PORTS-1:0] pcr_taken_valid,
    output lvf_pkg::offset_t [lvf_pkg::PC_READ_PORTS-1:0] pcr_taken_offset,
    output lvf_pkg::vaddr_t [lvf_pkg::PC_READ_PORTS-1:0] pcr_next_pc,
    output logic pf_req_valid,
    input logic pf_req_ready,
    output lvf_pkg::ftq_ptr_t pf_req_ptr,
    output lvf_pkg::vaddr_t pf_req_start_pc
);

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  // Read ports of the fetch targets
  localparam int unsigned READ_REQ = 0;
  localparam int unsigned READ_PF = 1;
  localparam int unsigned READ_CHK = 2;
  localparam int unsigned READ_REDIRECT = 3;
  localparam int unsigned READ_HEAD = 4;
  localparam int unsigned READ_BE_START = 5;
  localparam int unsigned READ_WB_START = 6;
  localparam int unsigned READ_REQ_AFTER = 7;
  localparam int unsigned READ_PF_AFTER = 8;
  localparam int unsigned READ_PCR = 9;
  localparam int unsigned TARGET_READS = READ_PCR + PC_READ_PORTS;

  // Read ports of the snapshots and predecode results
  localparam int unsigned ROW_REDIRECT = 0;
  localparam int unsigned ROW_HEAD = 1;
  localparam int unsigned ROW_READS = 2;
  localparam int unsigned ROW_CHK = 2;
  localparam int unsigned SNAPSHOT_READS = 3;

  // Pointers and events
  ftq_ptr_t                 bpu_ptr;
  ftq_ptr_t                 pf_ptr;
  ftq_ptr_t                 ifu_ptr;
  ftq_ptr_t                 commit_ptr;
  logic     [FTQ_IDX_W-1:0] commit_next_idx;
  logic                     early_sent;
  logic     [FTQ_IDX_W-1:0] ifu_after_idx;
  logic     [FTQ_IDX_W-1:0] pf_after_idx;
  logic                     pf_step;

  logic                     be_fire;
  logic                     be_flush_fire;
  logic                     ifu_redirect_fire;
  logic                     redirect_fire;
  ftq_ptr_t                 redirect_ptr;
  logic                     s3_override_fire;
  logic                     override_fire;
  ftq_ptr_t                 override_ptr;
  logic                     override_from_s3;
  logic                     s3_data_write;
  logic                     s2_data_write;
  logic                     s3_pred_write;
  logic                     s2_pred_write;
  logic                     wb_accept;
  logic                     req_fire;
  logic                     pf_fire;
  logic                     head_ready;
  logic                     head_valid;
  logic                     chk_written;

  // The fetch side acts on fences and the rest of the context, and the FTQ
  // needs only the fact of an IFU redirect, not its reason.
  /* verilator lint_off UNUSEDSIGNAL */
  logic                     unused_inputs;
  assign unused_inputs = ^{be_redirect.fence_i, be_redirect.sfence, be_redirect.ctx.satp_asid,
                           be_redirect.ctx.satp_ppn, be_redirect.ctx.pmpcfg,
                           be_redirect.ctx.pmpaddr, ifu.wb_reason};
  /* verilator lint_on UNUSEDSIGNAL */

  // Read only by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  ftq_ptr_t                                        ifu_wb_ptr;
  logic                                            enq_fire;
  logic                                            early_send_consume;
  logic                                            s2_override_fire;
  logic                                            consume;
  logic                                            fetch_pending;
  logic                                            prefetch_pending;
  vaddr_t                                          req_start_pc_read;
  vaddr_t                                          pf_start_pc_read;
  /* verilator lint_on UNUSEDSIGNAL */

  // Entry state reads
  logic                                            sent_at_ifu;
  logic                                            sent_after_ifu;
  logic                                            final_at_chk;
  logic                                            head_open;
  logic                                            head_has_ops;
  logic                                            head_fresh;
  logic                                            head_ftb_hit;
  logic                                            head_ftb_written;
  logic                                            head_false_hit;
  logic                                            head_meta_written;
  logic         [BLOCK_PARCELS-1:0]                head_mispredict;
  logic                                            head_resolved;
  logic                                            head_resolved_taken;
  offset_t                                         head_resolved_offset;
  vaddr_t                                          head_resolved_target;
  ftb_entry_t                                      head_ftb_entry;
  bpu_meta_t                                       head_meta;

  // Redirect datapath
  block_pred_t                                     redirect_pred;
  logic         [BLOCK_PARCELS-1:0]                redirect_keep;
  logic         [BLOCK_PARCELS-1:0]                redirect_mispredict;
  logic                                            redirect_taken;
  offset_t                                         redirect_offset;
  vaddr_t                                          redirect_target;
  fetch_flush_t                                    flush;
  bpu_restart_t                                    restart;
  logic         [    FTQ_IDX_W-1:0]                redirect_read_idx;

  // Registered PC read indices
  logic         [PC_READ_PORTS-1:0][FTQ_IDX_W-1:0] pcr_idx_q;

  lvf_ftq_control #(
      .ENTRIES(ENTRIES)
  ) u_control (
      .clk               (clk),
      .rst_n             (rst_n),
      .enq_valid         (bpu.enq_valid),
      .enq_ready         (bpu.enq_ready),
      .s2_valid          (bpu.s2_valid),
      .s2_override       (bpu.s2_override),
      .s2_ptr            (bpu.s2_ptr),
      .s3_valid          (bpu.s3_valid),
      .s3_override       (bpu.s3_override),
      .s3_ptr            (bpu.s3_ptr),
      .be_valid          (be_redirect.valid),
      .be_ptr            (be_redirect.ptr),
      .req_fire          (req_fire),
      .wb_valid          (ifu.wb_valid),
      .wb_redirect       (ifu.wb_redirect),
      .wb_ptr            (ifu.wb_ptr),
      .chk_ptr           (ifu.chk_ptr),
      .chk_written       (chk_written),
      .pf_fire           (pf_fire),
      .sent_at_ifu       (sent_at_ifu),
      .sent_after_ifu    (sent_after_ifu),
      .head_ready        (head_ready),
      .head_consume      (commit.head_consume),
      .head_valid        (head_valid),
      .bpu_ptr           (bpu_ptr),
      .pf_ptr            (pf_ptr),
      .ifu_ptr           (ifu_ptr),
      .ifu_wb_ptr        (ifu_wb_ptr),
      .commit_ptr        (commit_ptr),
      .commit_next_idx   (commit_next_idx),
      .early_sent        (early_sent),
      .fetch_pending     (fetch_pending),
      .prefetch_pending  (prefetch_pending),
      .ifu_after_idx     (ifu_after_idx),
      .pf_after_idx      (pf_after_idx),
      .pf_step           (pf_step),
      .req_valid         (ifu.req_valid),
      .pf_req_valid      (pf_req_valid),
      .enq_fire          (enq_fire),
      .early_send_consume(early_send_consume),
      .be_fire           (be_fire),
      .be_flush_fire     (be_flush_fire),
      .ifu_redirect_fire (ifu_redirect_fire),
      .redirect_fire     (redirect_fire),
      .redirect_ptr      (redirect_ptr),
      .s3_override_fire  (s3_override_fire),
      .s2_override_fire  (s2_override_fire),
      .override_fire     (override_fire),
      .override_ptr      (override_ptr),
      .override_from_s3  (override_from_s3),
      .s3_data_write     (s3_data_write),
      .s2_data_write     (s2_data_write),
      .s3_pred_write     (s3_pred_write),
      .s2_pred_write     (s2_pred_write),
      .wb_accept         (wb_accept),
      .consume           (consume)
  );

  // Write s1's block into the free slot at bpu_ptr whenever there is room,
  // also when s1 is empty or a redirect or an override drops the enqueue. The
  // BPU's enq_valid waits for the kill and both overrides, so it stays off the
  // write enables. bpu_ptr does not advance without the enqueue, so the slot
  // stays dead.
  logic enq_write;

  assign enq_write = bpu.enq_ready;

  // Read the rows of the redirected entry. The same index writes the entry,
  // because an IFU redirect never fires beside a back-end one, and it does
  // not wait for the live check that be_fire makes.
  assign redirect_read_idx = be_redirect.valid ? be_redirect.ptr.idx : ifu.wb_ptr.idx;

  // Fetch targets
  logic        [TARGET_READS-1:0][FTQ_IDX_W-1:0] target_read_idx;
  block_pred_t [TARGET_READS-1:0]                target_read;

  always_comb begin
    target_read_idx[READ_REQ]       = ifu_ptr.idx;
    target_read_idx[READ_PF]        = pf_ptr.idx;
    target_read_idx[READ_CHK]       = ifu.chk_ptr.idx;
    target_read_idx[READ_REDIRECT]  = redirect_read_idx;
    target_read_idx[READ_HEAD]      = commit_ptr.idx;
    target_read_idx[READ_BE_START]  = be_redirect.ptr.idx;
    target_read_idx[READ_WB_START]  = ifu.wb_ptr.idx;
    target_read_idx[READ_REQ_AFTER] = ifu_after_idx;
    target_read_idx[READ_PF_AFTER]  = pf_after_idx;
    for (int p = 0; p < PC_READ_PORTS; p++) begin
      target_read_idx[READ_PCR+p] = pcr_idx_q[p];
    end
  end

  lvf_ftq_target_queue #(
      .ENTRIES(ENTRIES),
      .READS  (TARGET_READS)
  ) u_targets (
      .clk           (clk),
      .enq_write     (enq_write),
      .enq_idx       (bpu_ptr.idx),
      .enq_pred      (bpu.enq_pred),
      .s2_write      (s2_pred_write),
      .s2_idx        (bpu.s2_ptr.idx),
      .s2_pred       (bpu.s2_pred),
      .s3_write      (s3_pred_write),
      .s3_idx        (bpu.s3_ptr.idx),
      .s3_pred       (bpu.s3_pred),
      .redirect_write(redirect_fire),
      .redirect_idx  (redirect_read_idx),
      .redirect_end  (redirect_pred),
      .read_idx      (target_read_idx),
      .read_data     (target_read)
  );

  // Redirect snapshots
  logic          [SNAPSHOT_READS-1:0][FTQ_IDX_W-1:0] snapshot_read_idx;
  logic          [     ROW_READS-1:0][FTQ_IDX_W-1:0] pd_read_idx;
  bpu_snapshot_t [SNAPSHOT_READS-1:0]                snapshot_read;
  pd_block_t     [     ROW_READS-1:0]                pd_read;

  assign snapshot_read_idx[ROW_REDIRECT] = redirect_read_idx;
  assign snapshot_read_idx[ROW_HEAD]     = commit_ptr.idx;
  assign snapshot_read_idx[ROW_CHK]      = ifu.chk_ptr.idx;

  // An IFU redirect takes its predecode results from the writeback itself
  assign pd_read_idx[ROW_REDIRECT]       = be_redirect.ptr.idx;
  assign pd_read_idx[ROW_HEAD]           = commit_ptr.idx;

  lvf_ftq_array #(
      .T      (bpu_snapshot_t),
      .ENTRIES(ENTRIES),
      .READS  (SNAPSHOT_READS)
  ) u_snapshots (
      .clk       (clk),
      .write     (enq_write),
      .write_idx (bpu_ptr.idx),
      .write_data(bpu.enq_snapshot),
      .read_idx  (snapshot_read_idx),
      .read_data (snapshot_read)
  );

  // Predecode results
  lvf_ftq_array #(
      .T      (pd_block_t),
      .ENTRIES(ENTRIES),
      .READS  (ROW_READS)
  ) u_predecode (
      .clk       (clk),
      .write     (wb_accept),
      .write_idx (ifu.wb_ptr.idx),
      .write_data(ifu.wb_pd),
      .read_idx  (pd_read_idx),
      .read_data (pd_read)
  );

  // Bypass the writeback for a back-end redirect of the entry it writes, which the back end may
  // name in that cycle after an op that the IFU released early
  pd_block_t redirect_pd_row;

  assign redirect_pd_row = (ifu.wb_valid && ifu.wb_ptr.idx == be_redirect.ptr.idx) ? ifu.wb_pd :
      pd_read[ROW_REDIRECT];

  // Predictor entries and meta, s3 ahead of s2 on the single write port
  logic                       ftb_write;
  logic       [FTQ_IDX_W-1:0] ftb_write_idx;
  ftb_entry_t                 ftb_write_entry;
  logic                       ftb_write_hit;

  always_comb begin
    ftb_write = s3_data_write || s2_data_write;
    if (s3_data_write) begin
      ftb_write_idx   = bpu.s3_ptr.idx;
      ftb_write_entry = bpu.s3_ftb_entry;
      ftb_write_hit   = bpu.s3_pred.ftb_hit;
    end else begin
      ftb_write_idx   = bpu.s2_ptr.idx;
      ftb_write_entry = bpu.s2_ftb_entry;
      ftb_write_hit   = bpu.s2_pred.ftb_hit;
    end
  end

  lvf_ftq_predictor_queue #(
      .ENTRIES(ENTRIES)
  ) u_predictor (
      .clk            (clk),
      .rst_n          (rst_n),
      .ftb_write      (ftb_write),
      .ftb_write_idx  (ftb_write_idx),
      .ftb_write_entry(ftb_write_entry),
      .meta_write     (s3_data_write),
      .meta_write_idx (bpu.s3_ptr.idx),
      .meta_write_data(bpu.s3_meta),
      .head_next_idx  (commit_next_idx),
      .head_ftb_entry (head_ftb_entry),
      .head_meta      (head_meta),
      .head_fresh     (head_fresh)
  );

  // Commit state
  logic [BLOCK_PARCELS-1:0] wb_keep;

  assign wb_keep = ifu_redirect_fire ? redirect_keep : '1;

  lvf_ftq_commit_state #(
      .ENTRIES(ENTRIES)
  ) u_commit_state (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq_write   (enq_write),
      .enq_idx     (bpu_ptr.idx),
      .wb_write    (wb_accept),
      .wb_idx      (ifu.wb_ptr.idx),
      .wb_op_valid (ifu.wb_op_valid),
      .wb_keep     (wb_keep),
      .trunc_write (be_fire),
      .trunc_idx   (be_redirect.ptr.idx),
      .trunc_keep  (redirect_keep),
      .cm_valid    (cm_valid),
      .cm_ptr      (cm_ptr),
      .cm_offset   (cm_offset),
      .head_idx    (commit_ptr.idx),
      .head_open   (head_open),
      .head_has_ops(head_has_ops)
  );

  assign head_ready = !head_open && head_fresh;

  // Hit, sent, final and resolution
  lvf_ftq_entry_state #(
      .ENTRIES(ENTRIES)
  ) u_entry_state (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enq_write           (enq_write),
      .enq_idx             (bpu_ptr.idx),
      .enq_sent            (early_sent),
      .req_fire            (req_fire),
      .req_idx             (ifu_ptr.idx),
      .s3_write            (s3_pred_write),
      .s3_idx              (bpu.s3_ptr.idx),
      .ftb_write           (ftb_write),
      .ftb_idx             (ftb_write_idx),
      .ftb_hit             (ftb_write_hit),
      .meta_write          (s3_data_write),
      .meta_idx            (bpu.s3_ptr.idx),
      .false_hit_write     (wb_accept && ifu.wb_false_hit),
      .false_hit_idx       (ifu.wb_ptr.idx),
      .redirect_write      (redirect_fire),
      .redirect_idx        (redirect_read_idx),
      .redirect_keep       (redirect_keep),
      .redirect_mispredict (redirect_mispredict),
      .redirect_taken      (redirect_taken),
      .redirect_offset     (redirect_offset),
      .redirect_target     (redirect_target),
      .sent_idx            (ifu_ptr.idx),
      .sent                (sent_at_ifu),
      .sent_after_idx      (ifu_after_idx),
      .sent_after          (sent_after_ifu),
      .final_idx           (ifu.chk_ptr.idx),
      .final_pred          (final_at_chk),
      .head_idx            (commit_ptr.idx),
      .head_ftb_hit        (head_ftb_hit),
      .head_ftb_written    (head_ftb_written),
      .head_false_hit      (head_false_hit),
      .head_meta_written   (head_meta_written),
      .head_mispredict     (head_mispredict),
      .head_resolved       (head_resolved),
      .head_resolved_taken (head_resolved_taken),
      .head_resolved_offset(head_resolved_offset),
      .head_resolved_target(head_resolved_target)
  );

  // Redirect datapath
  lvf_ftq_redirect u_redirect (
      .clk              (clk),
      .rst_n            (rst_n),
      .be_kind          (be_redirect.kind),
      .be_ptr           (be_redirect.ptr),
      .be_offset        (be_redirect.offset),
      .be_target        (be_redirect.target),
      .be_taken         (be_redirect.taken),
      .be_priv          (be_redirect.ctx.priv),
      .be_satp_mode     (be_redirect.ctx.satp_mode),
      .be_valid         (be_redirect.valid),
      .be_fire          (be_fire),
      .be_flush_fire    (be_flush_fire),
      .ifu_redirect_fire(ifu_redirect_fire),
      .redirect_ptr     (redirect_ptr),
      .wb_offset        (ifu.wb_offset),
      .wb_taken         (ifu.wb_taken),
      .wb_target        (ifu.wb_target),
      .wb_pd            (ifu.wb_pd),
      .pd_row           (redirect_pd_row),
      .pred_row         (target_read[READ_REDIRECT]),
      .be_start_pc      (target_read[READ_BE_START].start_pc),
      .wb_start_pc      (target_read[READ_WB_START].start_pc),
      .snapshot_row     (snapshot_read[ROW_REDIRECT]),
      .override_fire    (override_fire),
      .override_ptr     (override_from_s3 ? bpu.s3_ptr : bpu.s2_ptr),
      .redirect_pred    (redirect_pred),
      .keep             (redirect_keep),
      .mispredict       (redirect_mispredict),
      .resolved_taken   (redirect_taken),
      .resolved_offset  (redirect_offset),
      .resolved_target  (redirect_target),
      .flush            (flush),
      .restart          (restart)
  );

  // BPU
  assign bpu.enq_ptr = bpu_ptr;
  assign bpu.kill    = redirect_fire;
  assign bpu.restart = restart;

  // Registered start PCs of the fetch and prefetch requests
  lvf_ftq_send #(
      .ENTRIES(ENTRIES)
  ) u_send (
      .clk               (clk),
      .ifu_idx           (ifu_ptr.idx),
      .ifu_after_idx     (ifu_after_idx),
      .ifu_after_start_pc(target_read[READ_REQ_AFTER].start_pc),
      .req_step          (req_fire),
      .pf_idx            (pf_ptr.idx),
      .pf_after_idx      (pf_after_idx),
      .pf_after_start_pc (target_read[READ_PF_AFTER].start_pc),
      .pf_step           (pf_step),
      .enq_write         (enq_write),
      .enq_idx           (bpu_ptr.idx),
      .enq_start_pc      (bpu.enq_pred.start_pc),
      .s3_write          (s3_data_write),
      .s3_idx            (bpu.s3_ptr.idx),
      .s3_start_pc       (bpu.s3_pred.start_pc),
      .s2_write          (s2_data_write),
      .s2_idx            (bpu.s2_ptr.idx),
      .s2_start_pc       (bpu.s2_pred.start_pc),
      .req_start_pc      (ifu.req_start_pc),
      .pf_req_start_pc   (pf_req_start_pc)
  );

  // Start PCs read at the pointers, for the checker
  assign req_start_pc_read           = target_read[READ_REQ].start_pc;
  assign pf_start_pc_read            = target_read[READ_PF].start_pc;

  // Fetch request
  assign ifu.req_ptr                 = ifu_ptr;
  assign req_fire                    = ifu.req_valid && ifu.req_ready;

  // Flush and check read
  assign ifu.flush                   = flush;
  assign ifu.chk_pred                = target_read[READ_CHK];
  assign ifu.chk_ras_top             = snapshot_read[ROW_CHK].ras_top;
  assign ifu.chk_written             = chk_written;
  assign ifu.chk_final               = chk_written && final_at_chk;

  // Prefetch request
  assign pf_req_ptr                  = pf_ptr;
  assign pf_fire                     = pf_req_valid && pf_req_ready;

  // Commit head
  assign commit.head_valid           = head_valid;
  assign commit.head_ptr             = commit_ptr;
  assign commit.head_has_ops         = head_has_ops;
  assign commit.head_pred            = target_read[READ_HEAD];
  assign commit.head_ftb_hit         = head_ftb_hit;
  assign commit.head_ftb_entry       = head_ftb_written ? head_ftb_entry : '0;
  assign commit.head_meta            = head_meta_written ? head_meta : '0;
  assign commit.head_snapshot        = snapshot_read[ROW_HEAD];
  assign commit.head_pd              = pd_read[ROW_HEAD];
  assign commit.head_false_hit       = head_false_hit;
  assign commit.head_mispredict      = head_mispredict;
  assign commit.head_resolved        = head_resolved;
  assign commit.head_resolved_taken  = head_resolved_taken;
  assign commit.head_resolved_offset = head_resolved_offset;
  assign commit.head_resolved_target = head_resolved_target;

  // PC read ports
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pcr_idx_q <= '0;
    end else begin
      pcr_idx_q <= pcr_idx;
    end
  end

  always_comb begin
    for (int p = 0; p < PC_READ_PORTS; p++) begin
      pcr_start_pc[p]     = target_read[READ_PCR+p].start_pc;
      pcr_taken_valid[p]  = target_read[READ_PCR+p].taken;
      pcr_taken_offset[p] = target_read[READ_PCR+p].taken_offset;
      pcr_next_pc[p]      = target_read[READ_PCR+p].next_pc;
    end
  end

endmodule
