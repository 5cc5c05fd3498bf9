// Instruction fetch unit

module lvf_ifu
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
  import lvf_uop_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    // The IFU reads only the fusion and micro-op cache enables
    /* verilator lint_off UNUSEDSIGNAL */
    input  lvf_pkg::cfg_enable_t  cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lvf_pkg::be_redirect_t be_redirect,
    input  logic                  s3_valid,
    input  lvf_pkg::ftq_ptr_t     s3_ptr,
    input  lvf_pkg::block_pred_t  s3_pred,
           lvf_ftq_ifu_if.ifu     ftq,
           lvf_fetch_mem_if.ifu   mem,
           lvf_ifu_ibuf_if.ifu    ibuf,
    output lvf_pkg::uop_events_t  uop_events
);

  // Redirects and kills of this cycle
  logic                              be_flush;
  logic                              be_fetch;
  logic                              override;
  logic                              f5_done;
  logic                              complete;
  logic                              ifu_redirect;

  // Merge of the two paths into F5
  logic                              f5_load;
  logic                              f5_capture;
  logic                              u3_take;
  logic                              u3_pick;
  ftq_ptr_t                          next_ptr;

  // -------------------------------------------------------------------------
  // Stage registers
  // -------------------------------------------------------------------------

  // Redirect to a faulting target
  logic                              fault_valid;
  ftq_ptr_t                          fault_ptr;
  vaddr_t                            fault_vaddr;
  exc_cause_e                        fault_cause;

  // F5
  logic                              f5_valid;
  block_info_t                       f5_block;
  logic                              f5_skip;
  parcel_chk_t   [BLOCK_PARCELS-1:0] f5_chk;
  vaddr_t        [BLOCK_PARCELS-1:0] f5_target;
  lane_op_t      [  IFU_OPS_MAX-1:0] f5_lanes;
  logic          [ LANE_COUNT_W-1:0] f5_lane_count;
  block_pred_t                       f5_pred;
  vaddr_t                            f5_ras_top;
  logic                              f5_written;
  logic                              f5_final;
  logic                              f5_fresh;
  logic                              f5_from_uop;
  logic                              early_sent;

  // Writeback register
  logic                              wb_valid_q;
  logic                              wb_redirect_q;
  ftq_ptr_t                          wb_ptr_q;
  pd_block_t                         wb_pd_q;
  logic          [BLOCK_PARCELS-1:0] wb_op_valid_q;
  ifu_redirect_e                     wb_reason_q;
  offset_t                           wb_offset_q;
  logic                              wb_taken_q;
  vaddr_t                            wb_target_q;
  logic                              wb_false_hit_q;

  // Spill bit of the last block that left F5, kept with its FTQ pointer
  logic                              spill_valid;
  ftq_ptr_t                          spill_ptr;
  vaddr_t                            last_seq_pc;

  // -------------------------------------------------------------------------
  // Check stage (F5)
  // -------------------------------------------------------------------------

  logic          [BLOCK_PARCELS-1:0] keep_parcels;
  pd_block_t                         check_pd;
  logic          [BLOCK_PARCELS-1:0] check_op_valid;
  logic                              check_redirect;
  ifu_redirect_e                     check_reason;
  offset_t                           check_offset;
  logic                              check_taken;
  vaddr_t                            check_target;
  logic                              check_false_hit;
  logic                              check_spill;

  lvf_ifu_check u_check (
      .start_pc       (f5_block.start_pc),
      .upper_inc      (f5_block.upper_inc),
      .skip           (f5_skip),
      .fault_block    (f5_block.fault_block),
      .chk            (f5_chk),
      .target         (f5_target),
      .pred           (f5_pred),
      .ras_top        (f5_ras_top),
      .keep_parcels   (keep_parcels),
      .pd             (check_pd),
      .op_valid       (check_op_valid),
      .redirect       (check_redirect),
      .reason         (check_reason),
      .last_offset    (check_offset),
      .taken          (check_taken),
      .redirect_target(check_target),
      .false_hit      (check_false_hit),
      .spill          (check_spill)
  );

  // Finish the block once its prediction is final and the buffer has room. The prediction
  // read earlier is still the final one when the FTQ now reports it final and no override
  // has named the entry since that read.
  logic override_f5;
  logic override_f4;
  logic pred_final;

  // Take backend alone as a back-end flush. The FTQ raises it only with valid, and valid also
  // carries the late overrides from the BPU, which then stay off the fetch address.
  assign be_flush     = ftq.flush.backend;
  assign be_fetch     = be_flush && ftq.flush.refetch;
  assign ifu_redirect = rst_n && wb_valid_q && wb_redirect_q && !be_flush;
  assign pred_final   = f5_final || (f5_fresh && ftq.chk_final);
  assign f5_done      = f5_valid && f5_written && pred_final && ibuf.enq_ready && !ifu_redirect;
  assign complete     = f5_done && !be_flush;
  assign override     = ftq.flush.valid && !ftq.flush.backend && !ifu_redirect;
  assign override_f5  = ftq.flush.valid && !ftq.flush.backend && ftq.flush.ptr == f5_block.ptr;
  assign override_f4  = ftq.flush.valid && !ftq.flush.backend && ftq.flush.ptr == next_ptr;

  // Take the s3 result of the entry in F5, or of the one entering, straight from the BPU,
  // because the FTQ writes it only at the end of the cycle and it is the entry's last word
  logic s3_f5;
  logic s3_f4;

  assign s3_f5 = s3_valid && s3_ptr == f5_block.ptr;
  assign s3_f4 = s3_valid && s3_ptr == next_ptr;

  // Register the writeback at the end of the check stage. Its IFU redirect acts in the next
  // cycle, in the FTQ and here alike, so nothing that leaves the IFU waits for the check.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wb_valid_q    <= 1'b0;
      wb_redirect_q <= 1'b0;
    end else begin
      wb_valid_q    <= complete;
      wb_redirect_q <= complete && check_redirect;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      wb_ptr_q       <= f5_block.ptr;
      wb_pd_q        <= check_pd;
      wb_op_valid_q  <= check_op_valid;
      wb_reason_q    <= check_reason;
      wb_offset_q    <= check_offset;
      wb_taken_q     <= check_taken;
      wb_target_q    <= check_target;
      wb_false_hit_q <= check_false_hit;
    end
  end

  assign ftq.wb_valid     = rst_n && wb_valid_q;
  assign ftq.wb_ptr       = wb_ptr_q;
  assign ftq.wb_pd        = wb_pd_q;
  assign ftq.wb_op_valid  = wb_op_valid_q;
  assign ftq.wb_redirect  = rst_n && wb_redirect_q;
  assign ftq.wb_reason    = wb_reason_q;
  assign ftq.wb_offset    = wb_offset_q;
  assign ftq.wb_taken     = wb_taken_q;
  assign ftq.wb_target    = wb_target_q;
  assign ftq.wb_false_hit = wb_false_hit_q;

  // Release the first op of a micro-op hit early, when it belongs to the block whatever the
  // final prediction says and the block will complete before the op can be taken
  logic early_release;

  assign early_release = f5_valid && f5_from_uop && !f5_final && !early_sent && f5_written &&
      !f5_skip && f5_lane_count != '0 && ibuf.empty && !be_flush && !ifu_redirect && !f5_done;

  always_ff @(posedge clk) begin
    if (!rst_n || be_flush || ifu_redirect || f5_done || f5_load) begin
      early_sent <= 1'b0;
    end else if (early_release) begin
      early_sent <= 1'b1;
    end
  end

  // Hold the released op off the port in the next cycle when the block cannot complete there.
  // That happens only when an override that s3 did not raise names the block before its
  // prediction is final, and is known a cycle ahead, so the port is driven from a flop.
  logic dlv_hold_q;

  always_ff @(posedge clk) begin
    if (!rst_n || be_flush) begin
      dlv_hold_q <= 1'b0;
    end else begin
      dlv_hold_q <= (early_release || (early_sent && !f5_done)) && override_f5 &&
          !ftq.chk_final && !s3_f5;
    end
  end

  assign ibuf.dlv_hold  = dlv_hold_q;

  // Enqueue the kept ops
  assign ibuf.enq_valid = rst_n && (f5_done || early_release);

  lvf_ifu_enqueue u_enqueue (
      .block        (f5_block),
      .lanes        (f5_lanes),
      .lane_count   (f5_lane_count),
      .keep_parcels (keep_parcels),
      .early_release(early_release),
      .early_sent   (early_sent),
      .enq_mask     (ibuf.enq_mask),
      .enq_ops      (ibuf.enq_ops)
  );

  // -------------------------------------------------------------------------
  // F3 and F4: predecode, fusion and placement
  // -------------------------------------------------------------------------

  logic                            f4_valid;
  logic                            f4_killed;
  logic                            f4_dead;
  logic                            f4_leave;
  logic                            f4_move;
  logic                            f4_skip;
  block_info_t                     f4_block;
  lane_op_t    [  IFU_OPS_MAX-1:0] f4_lanes;
  logic        [ LANE_COUNT_W-1:0] f4_lane_count;
  parcel_chk_t [BLOCK_PARCELS-1:0] f4_chk;
  vaddr_t      [BLOCK_PARCELS-1:0] f4_target;
  logic                            fault_load;
  logic                            resp_take;

  lvf_ifu_decode u_decode (
      .clk           (clk),
      .rst_n         (rst_n),
      .fusion        (cfg.fusion),
      .be_flush      (be_flush),
      .ifu_redirect  (ifu_redirect),
      .redirect_ptr  (wb_ptr_q),
      .override      (override),
      .override_ptr  (ftq.flush.ptr),
      .fault_valid   (fault_valid),
      .fault_ptr     (fault_ptr),
      .fault_vaddr   (fault_vaddr),
      .fault_cause   (fault_cause),
      .fault_load    (fault_load),
      .resp_valid    (mem.resp_valid),
      .resp_ready    (mem.resp_ready),
      .resp_ptr      (mem.resp_ptr),
      .resp_vaddr    (mem.resp_vaddr),
      .resp_data     (mem.resp_data),
      .resp_exc_valid(mem.resp_exc_valid),
      .resp_exc_cause(mem.resp_exc_cause),
      .resp_global   (mem.resp_global),
      .resp_take     (resp_take),
      .next_ptr      (next_ptr),
      .f4_dead       (f4_dead),
      .f4_leave      (f4_leave),
      .f4_skip       (f4_skip),
      .f4_valid      (f4_valid),
      .f4_killed     (f4_killed),
      .f4_block      (f4_block),
      .f4_lanes      (f4_lanes),
      .f4_lane_count (f4_lane_count),
      .f4_chk        (f4_chk),
      .f4_target     (f4_target)
  );

  // -------------------------------------------------------------------------
  // F0: block selection
  // -------------------------------------------------------------------------

  ftq_ptr_t be_next_ptr;
  ftq_ptr_t ifu_next_ptr;
  logic     lookup_ready;
  logic     uop_hold;

  // Hold requests while U1 cannot take their lookup. A redirect fetch never waits. A back-end
  // flush empties the memory side and U1. An IFU redirect of entry j comes after every request
  // of j and older was answered or served, and its kill removes the younger ones, which then
  // count neither against req_ready nor in U1's skid register.
  assign uop_hold     = cfg.uop_cache && !lookup_ready;

  assign be_next_ptr  = ftq_ptr_inc(ftq.flush.ptr);
  assign ifu_next_ptr = ftq_ptr_inc(wb_ptr_q);

  lvf_ifu_request u_request (
      .clk         (clk),
      .rst_n       (rst_n),
      .ftq_valid   (ftq.req_valid),
      .ftq_ready   (ftq.req_ready),
      .ftq_ptr     (ftq.req_ptr),
      .ftq_vaddr   (ftq.req_start_pc),
      .be_flush    (be_flush),
      .be_fetch    (be_fetch && !ftq.flush.target_fault),
      .be_ptr      (be_next_ptr),
      .be_vaddr    (ftq.flush.target),
      .ifu_redirect(ifu_redirect),
      .ifu_ptr     (ifu_next_ptr),
      .ifu_vaddr   (wb_target_q),
      .override    (override),
      .override_ptr(ftq.flush.ptr),
      .hold        (uop_hold),
      .req_valid   (mem.req_valid),
      .req_ready   (mem.req_ready),
      .req_ptr     (mem.req_ptr),
      .req_vaddr   (mem.req_vaddr)
  );

  assign mem.req_lookup = cfg.uop_cache;

  // Kill requests that the memory side still holds
  assign mem.kill_all   = rst_n && be_flush;
  assign mem.kill_valid = rst_n && !be_flush && (ifu_redirect || override);
  assign mem.kill_ptr   = ifu_redirect ? wb_ptr_q : ftq.flush.ptr;

  // Turn a redirect to a faulting target into a window with no bytes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_valid <= 1'b0;
    end else if (be_flush) begin
      fault_valid <= be_fetch && ftq.flush.target_fault;
    end else if (fault_load) begin
      fault_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (be_flush) begin
      fault_ptr   <= be_next_ptr;
      fault_vaddr <= ftq.flush.target;
      fault_cause <= ftq.flush.target_cause;
    end
  end

  // -------------------------------------------------------------------------
  // Micro-op path: lookup beside the window request, U3 view and merge
  // -------------------------------------------------------------------------

  // Look up every request beside its fetch
  logic lookup_valid;

  assign lookup_valid = mem.req_valid && mem.req_ready && cfg.uop_cache;

  logic                        u3_valid;
  ftq_ptr_t                    u3_ptr;
  vaddr_t                      u3_vaddr;
  logic                        u3_found;
  logic                        u3_present;
  logic                        u3_skip;
  logic                        u3_two_lines;
  logic      [UOP_COUNT_W-1:0] u3_count0;
  logic      [UOP_COUNT_W-1:0] u3_count1;
  uop_line_t [            1:0] u3_lines;
  logic                        u3_data_bad;
  logic                        u3_decide;
  logic                        fill_valid;
  uop_fill_t                   fill;

  lvf_uop_cache u_uop_cache (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (cfg.uop_cache),
      .be_redirect (be_redirect),
      .lookup_valid(lookup_valid),
      .lookup_ready(lookup_ready),
      .lookup_ptr  (mem.req_ptr),
      .lookup_vaddr(mem.req_vaddr),
      .kill_all    (mem.kill_all),
      .kill_valid  (mem.kill_valid),
      .kill_ptr    (mem.kill_ptr),
      .ifu_redirect(wb_redirect_q),
      .u3_valid    (u3_valid),
      .u3_ptr      (u3_ptr),
      .u3_vaddr    (u3_vaddr),
      .u3_found    (u3_found),
      .u3_present  (u3_present),
      .u3_skip     (u3_skip),
      .u3_two_lines(u3_two_lines),
      .u3_count0   (u3_count0),
      .u3_count1   (u3_count1),
      .u3_lines    (u3_lines),
      .u3_data_bad (u3_data_bad),
      .u3_decide   (u3_decide),
      .u3_hit      (u3_take),
      .miss_valid  (mem.uop_miss_valid),
      .miss_ptr    (mem.uop_miss_ptr),
      .fill_valid  (fill_valid),
      .fill        (fill),
      .events      (uop_events)
  );

  // Rebuild the F5 view of the block in U3
  lane_op_t    [  IFU_OPS_MAX-1:0] u3_lanes;
  logic        [ LANE_COUNT_W-1:0] u3_lane_count;
  parcel_chk_t [BLOCK_PARCELS-1:0] u3_chk;
  vaddr_t      [BLOCK_PARCELS-1:0] u3_target;
  block_info_t                     u3_info;

  lvf_uop_unpack u_unpack (
      .start_pc  (u3_vaddr),
      .two_lines (u3_two_lines),
      .count0    (u3_count0),
      .count1    (u3_count1),
      .lines     (u3_lines),
      .lanes     (u3_lanes),
      .lane_count(u3_lane_count),
      .chk       (u3_chk),
      .target    (u3_target),
      .upper_inc (u3_info.upper_inc)
  );

  assign u3_info.ptr         = u3_ptr;
  assign u3_info.start_pc    = u3_vaddr;
  assign u3_info.fault_block = 1'b0;
  assign u3_info.global_page = 1'b0;
  assign u3_info.fill_ok     = 1'b0;

  // Take the next block in FTQ order from whichever path has it
  // Report each decision to the memory side, which parks a looked-up request that misses. A
  // block that a kill removes is not reported, because a new request of its entry may follow.
  logic u3_killed;

  assign u3_killed = entry_killed(
      u3_ptr, be_flush, ifu_redirect, wb_ptr_q, override, ftq.flush.ptr
  );
  assign mem.uop_valid = rst_n && u3_valid && u3_decide && !u3_killed;
  assign mem.uop_ptr = u3_ptr;
  assign mem.uop_hit = u3_take;

  lvf_fetch_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .be_flush    (be_flush),
      .flush_ptr   (ftq.flush.ptr),
      .ifu_redirect(ifu_redirect),
      .redirect_ptr(wb_ptr_q),
      .override    (override),
      .override_ptr(ftq.flush.ptr),
      .f5_valid    (f5_valid),
      .f5_final    (f5_final),
      .f5_written  (f5_written),
      .enq_ready   (ibuf.enq_ready),
      .f5_ptr      (f5_block.ptr),
      .f5_start_pc (f5_block.start_pc),
      .f5_upper_inc(f5_block.upper_inc),
      .f5_spill    (check_spill),
      .spill_valid (spill_valid),
      .spill_ptr   (spill_ptr),
      .last_seq_pc (last_seq_pc),
      .f4_valid    (f4_valid),
      .f4_killed   (f4_killed),
      .f4_ptr      (f4_block.ptr),
      .f4_start_pc (f4_block.start_pc),
      .f4_fault    (f4_block.fault_block),
      .f4_dead     (f4_dead),
      .f4_leave    (f4_leave),
      .f4_skip     (f4_skip),
      .f4_move     (f4_move),
      .u3_valid    (u3_valid),
      .u3_ptr      (u3_ptr),
      .u3_start_pc (u3_vaddr),
      .u3_found    (u3_found),
      .u3_skip     (u3_skip),
      .u3_data_bad (u3_data_bad),
      .u3_decide   (u3_decide),
      .u3_take     (u3_take),
      .u3_pick     (u3_pick),
      .next_ptr    (next_ptr),
      .f5_load     (f5_load),
      .f5_capture  (f5_capture),
      .chk_ptr     (ftq.chk_ptr)
  );

  // Fill from cache-path blocks that complete unflushed. A block whose lookup found its lines
  // but met a fill of its set is not filled again, because that refill would meet the next
  // lookup of the same block in a tight loop the same way.
  logic     no_refill_valid;
  ftq_ptr_t no_refill_ptr;

  always_ff @(posedge clk) begin
    if (!rst_n || be_flush) begin
      no_refill_valid <= 1'b0;
    end else if (u3_valid && u3_decide && !u3_found && u3_present) begin
      no_refill_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (u3_valid && u3_decide && !u3_found && u3_present) begin
      no_refill_ptr <= u3_ptr;
    end
  end

  assign fill_valid = complete && !f5_from_uop && f5_block.fill_ok &&
      !(no_refill_valid && no_refill_ptr == f5_block.ptr);

  lvf_uop_pack u_pack (
      .start_pc   (f5_block.start_pc),
      .skip       (f5_skip),
      .global_page(f5_block.global_page),
      .lanes      (f5_lanes),
      .lane_count (f5_lane_count),
      .chk        (f5_chk),
      .target     (f5_target),
      .fill       (fill)
  );

  // -------------------------------------------------------------------------
  // F5 registers
  // -------------------------------------------------------------------------

  // Load the valid bit as a block enters. Both candidates carry next_ptr, so the kills of the
  // entering block are those of next_ptr, which meet the late override only at the last gate.
  logic entry_killed_now;

  assign entry_killed_now = entry_killed(
      next_ptr, be_flush, ifu_redirect, wb_ptr_q, override, ftq.flush.ptr
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f5_valid <= 1'b0;
    end else begin
      f5_valid <= (f5_capture && !entry_killed_now) ||
          (f5_valid && !f5_done && !be_flush && !ifu_redirect);
    end
  end

  // Load the flags with the capture, which waits for no kill. A killed block leaves F5 empty,
  // and nothing reads the flags of an empty F5.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f5_written  <= 1'b0;
      f5_final    <= 1'b0;
      f5_fresh    <= 1'b0;
      f5_from_uop <= 1'b0;
    end else if (f5_capture) begin
      f5_written  <= ftq.chk_written;
      f5_final    <= ftq.chk_final;
      f5_fresh    <= !override_f4 || s3_f4;
      f5_from_uop <= u3_pick;
    end else if (f5_valid && !f5_final) begin
      f5_written <= ftq.chk_written;
      f5_final   <= ftq.chk_final;
      f5_fresh   <= !override_f5 || s3_f5;
    end
  end

  // Neither the path nor the capture waits for the kills, which gate only f5_load
  always_ff @(posedge clk) begin
    if (f5_capture && u3_pick) begin
      f5_block      <= u3_info;
      f5_skip       <= u3_skip;
      f5_chk        <= u3_chk;
      f5_target     <= u3_target;
      f5_lanes      <= u3_lanes;
      f5_lane_count <= u3_lane_count;
    end else if (f5_capture) begin
      f5_block      <= f4_block;
      f5_skip       <= f4_skip;
      f5_chk        <= f4_chk;
      f5_target     <= f4_target;
      f5_lanes      <= f4_lanes;
      f5_lane_count <= f4_lane_count;
    end
  end

  // Read the prediction of the entering block, or of the F5 block until it is final. The s3
  // result arrives late from the BPU, so it takes the last mux in front of the register.
  logic pred_read;
  logic pred_from_s3;

  assign pred_read    = f5_capture || (f5_valid && !f5_final);
  assign pred_from_s3 = pred_read && (f5_capture ? s3_f4 : s3_f5);

  always_ff @(posedge clk) begin
    if (pred_from_s3) begin
      f5_pred <= s3_pred;
    end else if (pred_read) begin
      f5_pred <= ftq.chk_pred;
    end
  end

  always_ff @(posedge clk) begin
    if (pred_read) begin
      f5_ras_top <= ftq.chk_ras_top;
    end
  end

  // Keep the spill bit with the pointer of the block that produced it
  always_ff @(posedge clk) begin
    if (!rst_n || be_flush) begin
      spill_valid <= 1'b0;
    end else if (complete) begin
      spill_valid <= check_spill && !check_redirect;
    end else if (override && ftq_younger(spill_ptr, ftq.flush.ptr)) begin
      spill_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      spill_ptr   <= f5_block.ptr;
      last_seq_pc <= seq_pc(f5_block.start_pc, f5_block.upper_inc);
    end
  end

endmodule
