// IFU checker

module lvf_ifu_checker
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // FTQ side
    input logic     req_valid,
    input logic     req_ready,
    input ftq_ptr_t req_ptr,
    input logic     flush_valid,
    input logic     flush_backend,
    input logic     flush_refetch,
    input ftq_ptr_t flush_ptr,
    input vaddr_t   flush_target,
    input logic     flush_target_fault,
    input logic     wb_valid,
    input ftq_ptr_t wb_ptr,
    input logic     wb_redirect,
    input vaddr_t   wb_target,

    // Check stage result, registered into the writeback
    input logic   done_redirect,
    input vaddr_t done_target,

    // Memory side
    input logic     mem_req_valid,
    input logic     mem_req_ready,
    input ftq_ptr_t mem_req_ptr,
    input vaddr_t   mem_req_vaddr,
    input logic     mem_resp_ready,
    input logic     mem_kill_all,

    // Buffer side
    input logic                     enq_valid,
    input logic                     enq_ready,
    input logic   [IFU_OPS_MAX-1:0] enq_mask,
    input fe_op_t [IFU_OPS_MAX-1:0] enq_ops,

    // Stages
    input logic     f3_load,
    input ftq_ptr_t f3_load_ptr,
    input logic     f5_load,
    input ftq_ptr_t f5_load_ptr,
    input logic     f5_valid,
    input ftq_ptr_t f5_ptr,
    input logic     f5_written,
    input vaddr_t   f5_start_pc,

    // Merge of the two paths and the early release
    input logic                         f4_move,
    input logic                         u3_take,
    input ftq_ptr_t                     next_ptr,
    input ftq_ptr_t                     chk_ptr,
    input logic                         f5_done,
    input logic                         f5_final,
    input logic                         f5_from_uop,
    input logic                         f5_skip,
    input logic     [BLOCK_PARCELS-1:0] keep_parcels,
    input logic                         ibuf_empty,
    input logic                         early_release,
    input logic                         early_sent,
    input logic                         early_kept,
    input logic                         dlv_hold,

    // Parcels of the F5 block
    input parcel_chk_t [BLOCK_PARCELS-1:0] f5_chk,

    // s3 result taken into F5
    input logic        s3_valid,
    input ftq_ptr_t    s3_ptr,
    input block_pred_t s3_pred,
    input block_pred_t f5_pred,

    // Micro-op lookups
    input logic     uop_cache,
    input logic     lookup_valid,
    input logic     lookup_ready,
    input ftq_ptr_t lookup_ptr,
    input ftq_ptr_t skid_ptr
);

  logic be_flush;
  logic override;
  logic ifu_redirect;

  assign be_flush     = flush_valid && flush_backend;
  assign ifu_redirect = wb_valid && wb_redirect && !be_flush;
  assign override     = flush_valid && !flush_backend && !ifu_redirect;

  // Next pointer expected at a point of the pipeline, moved by redirects and overrides
  function automatic ftq_ptr_t expect_next(
      ftq_ptr_t expected, logic step, ftq_ptr_t stepped, logic be_now, ftq_ptr_t be_ptr,
      logic ifu_now, ftq_ptr_t ifu_ptr, logic override_now, ftq_ptr_t override_ptr);
    ftq_ptr_t next;
    next = step ? ftq_ptr_inc(stepped) : expected;
    if (be_now) begin
      next = ftq_ptr_inc(be_ptr);
    end else if (ifu_now) begin
      next = ftq_ptr_inc(ifu_ptr);
    end else if (override_now && ftq_younger(next, ftq_ptr_inc(override_ptr))) begin
      next = ftq_ptr_inc(override_ptr);
    end
    return next;
  endfunction

  ftq_ptr_t wb_expected;
  ftq_ptr_t f3_expected;
  ftq_ptr_t f5_expected;
  ftq_ptr_t wb_last;
  logic     wb_seen;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_expected <= '0;
      f3_expected <= '0;
      f5_expected <= '0;
      wb_seen     <= 1'b0;
    end else begin
      wb_expected <= expect_next(
          wb_expected,
          wb_valid && !be_flush,
          wb_ptr,
          be_flush,
          flush_ptr,
          1'b0,
          wb_ptr,
          1'b0,
          flush_ptr
      );
      f3_expected <= expect_next(
          f3_expected,
          f3_load,
          f3_load_ptr,
          be_flush,
          flush_ptr,
          ifu_redirect,
          wb_ptr,
          override,
          flush_ptr
      );
      f5_expected <= expect_next(
          f5_expected,
          f5_load,
          f5_load_ptr,
          be_flush,
          flush_ptr,
          ifu_redirect,
          wb_ptr,
          override,
          flush_ptr
      );
      if (be_flush) begin
        wb_seen <= 1'b0;
      end else if (wb_valid) begin
        wb_seen <= 1'b1;
        wb_last <= wb_ptr;
      end
    end
  end

  // Order through the pipeline and exactly one writeback per entry
  // Windows of blocks that the micro-op cache served are never answered, so F3 may skip them
  a_f3_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) f3_load |-> !ftq_younger(
      f3_expected, f3_load_ptr
  ));

  a_f5_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) f5_load |-> f5_load_ptr == f5_expected);

  a_wb_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && !be_flush |-> wb_ptr == wb_expected);

  a_wb_once :
  assert property (@(posedge clk) disable iff (!rst_n)
    wb_valid && !be_flush && wb_seen |-> wb_ptr != wb_last);

  a_done_written :
  assert property (@(posedge clk) disable iff (!rst_n) f5_done |-> f5_valid && f5_written);

  // The writeback register holds the block that completed in the cycle before, and its IFU
  // redirect acts in its own cycle, when nothing in the check stage completes
  a_wb_registered :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> wb_valid == $past(
      f5_done && !be_flush
  ));

  a_wb_registered_data :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid |-> wb_ptr == $past(
      f5_ptr
  ) && wb_redirect == $past(
      done_redirect
  ) && wb_target == $past(
      done_target
  ));

  a_redirect_stops_check :
  assert property (@(posedge clk) disable iff (!rst_n)
    ifu_redirect |-> !f5_done && !enq_valid && !f5_load);

  a_redirect_next_ptr :
  assert property (@(posedge clk) disable iff (!rst_n) ifu_redirect |=> next_ptr == ftq_ptr_inc(
      $past(wb_ptr)
  ));

  // A back-end flush that meets a writeback names that entry or an older one, so the FTQ
  // drops the writeback
  a_wb_killed_dropped :
  assert property (@(posedge clk) disable iff (!rst_n) wb_valid && be_flush |-> !ftq_younger(
      flush_ptr, wb_ptr
  ));

  // An override never names an entry older than the one in the check stage
  a_override_behind_check :
  assert property (@(posedge clk) disable iff (!rst_n) override && f5_valid |-> !ftq_younger(
      f5_ptr, flush_ptr
  ));

  // Take every redirect fetch in its own cycle. The IFU keeps no held fetch, so a refused one
  // would be lost.
  a_backend_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    be_flush && flush_refetch && !flush_target_fault |->
      mem_req_valid && mem_req_ready && mem_req_ptr == ftq_ptr_inc(
      flush_ptr
  ) && mem_req_vaddr == flush_target);

  a_ifu_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    ifu_redirect |-> mem_req_valid && mem_req_ready && mem_req_ptr == ftq_ptr_inc(
      wb_ptr
  ) && mem_req_vaddr == wb_target);

  a_no_request_in_flush :
  assert property (@(posedge clk) disable iff (!rst_n) (be_flush || ifu_redirect) |-> !req_ready);

  // The IFU takes flush_backend alone as a back-end flush
  a_backend_with_valid :
  assert property (@(posedge clk) disable iff (!rst_n) flush_backend |-> flush_valid);

  a_backend_kill :
  assert property (@(posedge clk) disable iff (!rst_n) be_flush |-> mem_kill_all);

  // The block written back is the latest fetch of its entry, so no killed fetch gets through
  vaddr_t fetched_pc[FTQ_ENTRIES];

  always_ff @(posedge clk) begin
    if (mem_req_valid && mem_req_ready) begin
      fetched_pc[mem_req_ptr.idx] <= mem_req_vaddr;
    end
    if (be_flush && flush_refetch && flush_target_fault) begin
      fetched_pc[ftq_ptr_inc(flush_ptr).idx] <= flush_target;
    end
  end

  a_done_latest_fetch :
  assert property (@(posedge clk) disable iff (!rst_n)
    f5_done && !be_flush |-> f5_start_pc == fetched_pc[f5_ptr.idx]);

  // Buffer handshake
  a_enq_ready :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> enq_ready);

  logic [IFU_OPS_MAX-1:0] enq_ptr_ok;

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      enq_ptr_ok[i] = !enq_mask[i] || enq_ops[i].ftq_ptr == f5_ptr;
    end
  end

  a_enq_from_check :
  assert property (@(posedge clk) disable iff (!rst_n) enq_valid |-> f5_valid && &enq_ptr_ok);

  // Merge: one copy, at the next pointer, while the F5 read names it
  a_merge_next :
  assert property (@(posedge clk) disable iff (!rst_n)
    f5_load |-> f5_load_ptr == next_ptr && chk_ptr == next_ptr);

  a_merge_one_copy :
  assert property (@(posedge clk) disable iff (!rst_n) !(f4_move && u3_take));

  // Early release: its conditions, the kept op, and completion within two cycles
  a_early_conditions :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_release |-> f5_valid && f5_from_uop && !f5_final && f5_written && !f5_skip &&
      ibuf_empty && !be_flush);

  a_early_kept :
  assert property (@(posedge clk) disable iff (!rst_n) f5_done && early_sent |-> early_kept);

  a_early_completes :
  assert property (@(posedge clk) disable iff (!rst_n)
    early_release |=> ##[0:1] (f5_done || be_flush));

  a_early_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    (dlv_hold |-> early_sent && !f5_done) and
    (early_sent && !dlv_hold |-> f5_done || be_flush));

  // A fused pair leaves F5 whole
  logic [IFU_OPS_MAX-1:0] pair_split;

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic [4:0] second;
      second = 5'(enq_ops[i].ftq_offset) + (enq_ops[i].is_rvc ? 5'd1 : 5'd2);
      pair_split[i] = enq_valid && enq_mask[i] && enq_ops[i].fusion != FUSE_NONE &&
          (second >= 5'(BLOCK_PARCELS) || !keep_parcels[second[3:0]]);
    end
  end

  a_no_split :
  assert property (@(posedge clk) disable iff (!rst_n) pair_split == '0);

  // A kept pair lies inside the end that the writeback leaves in the FTQ. Without a redirect
  // that end is the prediction's, so the pair's second instruction must start before it.
  logic [BLOCK_PARCELS-1:0] pair_past_end;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [4:0] second;
      second = 5'(p) + (f5_chk[p].is_rvc ? 5'd1 : 5'd2);
      pair_past_end[p] = keep_parcels[p] && f5_chk[p].op_first && f5_chk[p].fused &&
          (f5_pred.taken ? second > 5'(f5_pred.taken_offset) : second >= f5_pred.fall_through);
    end
  end

  a_pair_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
    f5_done && !be_flush && !done_redirect |-> pair_past_end == '0);

  // The s3 result of the F5 entry is the prediction that F5 checks next
  a_s3_capture :
  assert property (@(posedge clk) disable iff (!rst_n)
    f5_valid && !f5_final && !f5_done && !be_flush && s3_valid && s3_ptr == f5_ptr |=>
      f5_pred == $past(
      s3_pred
  ));

  // The fetch of an IFU redirect is looked up with its request
  a_uop_redirect_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
    ifu_redirect && uop_cache |-> lookup_valid && lookup_ptr == ftq_ptr_inc(
      wb_ptr
  ));

  // The redirect's lookup goes ahead of the skid register, whose lookup must die with the
  // redirect because it would otherwise be lost
  a_uop_redirect_skid :
  assert property (@(posedge clk) disable iff (!rst_n)
    ifu_redirect && uop_cache && !lookup_ready |-> ftq_younger(
      skid_ptr, wb_ptr
  ));

  // Quiet in reset
  a_quiet_in_reset :
  assert property (@(posedge clk)
    !rst_n |-> !wb_valid && !mem_req_valid && !enq_valid && !req_ready && !mem_resp_ready);

  // Requests from the FTQ come in order, after the entry each redirect fetched itself
  ftq_ptr_t req_expected;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_expected <= '0;
    end else if (be_flush) begin
      req_expected <= flush_refetch ? ftq_ptr_inc(ftq_ptr_inc(flush_ptr)) : ftq_ptr_inc(flush_ptr);
    end else if (ifu_redirect) begin
      req_expected <= ftq_ptr_inc(ftq_ptr_inc(wb_ptr));
    end else begin
      req_expected <= expect_next(
          req_expected,
          req_valid && req_ready,
          req_ptr,
          1'b0,
          flush_ptr,
          1'b0,
          wb_ptr,
          override,
          flush_ptr
      );
    end
  end

  a_req_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    req_valid && req_ready |-> req_ptr == req_expected);

endmodule
