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

  // Split of a direct target into the bits summed and the bits selected
  localparam int unsigned LOW_W = TARGET_OFFSET_W;
  localparam int unsigned HIGH_W = VADDR_W - TARGET_OFFSET_W;

  // Redirects and kills of this cycle
  logic     be_flush;
  logic     be_fetch;
  logic     override;
  logic     f5_done;
  logic     complete;
  logic     ifu_redirect;

  // Merge of the two paths into F5
  logic     f5_load;
  logic     f5_capture;
  logic     u3_take;
  logic     u3_pick;
  ftq_ptr_t next_ptr;

  function automatic logic killed(ftq_ptr_t ptr, logic be_flush_now, logic ifu_redirect_now,
                                  ftq_ptr_t ifu_ptr, logic override_now, ftq_ptr_t override_ptr);
    return be_flush_now || (ifu_redirect_now && ftq_younger(ptr, ifu_ptr)) ||
        (override_now && ftq_younger(ptr, override_ptr));
  endfunction

  // -------------------------------------------------------------------------
  // Stage registers
  // -------------------------------------------------------------------------

  // Redirect fetches waiting for the memory side
  logic                              pend_valid;
  ftq_ptr_t                          pend_ptr;
  vaddr_t                            pend_vaddr;
  logic                              fault_valid;
  ftq_ptr_t                          fault_ptr;
  vaddr_t                            fault_vaddr;
  exc_cause_e                        fault_cause;

  // F3
  logic                              f3_valid;
  ftq_ptr_t                          f3_ptr;
  vaddr_t                            f3_vaddr;
  logic          [  WINDOW_BITS-1:0] f3_data;
  logic          [              1:0] f3_exc_valid;
  exc_cause_e    [              1:0] f3_exc_cause;
  logic                              f3_fault_block;
  logic                              f3_global;

  // F4
  logic                              f4_valid;
  block_info_t                       f4_block;
  parcel_t       [BLOCK_PARCELS-1:0] f4_parcels;
  parcel_info_t  [BLOCK_PARCELS-1:0] f4_info;
  logic          [BLOCK_PARCELS-1:0] f4_start_plain;
  logic          [BLOCK_PARCELS-1:0] f4_start_skip;
  logic          [       HIGH_W-1:0] f4_high_inc;
  logic          [       HIGH_W-1:0] f4_high_dec;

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

  assign be_flush     = ftq.flush.valid && ftq.flush.backend;
  assign be_fetch     = be_flush && ftq.flush.refetch;
  assign pred_final   = f5_final || (f5_fresh && ftq.chk_final);
  assign f5_done      = f5_valid && f5_written && pred_final && ibuf.enq_ready;
  assign complete     = f5_done && !be_flush;
  assign ifu_redirect = complete && check_redirect;
  assign override     = ftq.flush.valid && !ftq.flush.backend && !ifu_redirect;
  assign override_f5  = ftq.flush.valid && !ftq.flush.backend && ftq.flush.ptr == f5_block.ptr;
  assign override_f4  = ftq.flush.valid && !ftq.flush.backend && ftq.flush.ptr == next_ptr;

  // Take the s3 result of the entry in F5, or of the one entering, straight from the BPU,
  // because the FTQ writes it only at the end of the cycle and it is the entry's last word
  logic s3_f5;
  logic s3_f4;

  assign s3_f5            = s3_valid && s3_ptr == f5_block.ptr;
  assign s3_f4            = s3_valid && s3_ptr == next_ptr;

  // Writeback
  assign ftq.wb_valid     = rst_n && f5_done;
  assign ftq.wb_ptr       = f5_block.ptr;
  assign ftq.wb_pd        = check_pd;
  assign ftq.wb_op_valid  = check_op_valid;
  assign ftq.wb_redirect  = rst_n && f5_done && check_redirect;
  assign ftq.wb_reason    = check_reason;
  assign ftq.wb_offset    = check_offset;
  assign ftq.wb_taken     = check_taken;
  assign ftq.wb_target    = check_target;
  assign ftq.wb_false_hit = check_false_hit;

  // Release the first op of a micro-op hit early, when it belongs to the block whatever the
  // final prediction says and the block will complete before the op can be taken
  logic early_release;

  assign early_release = f5_valid && f5_from_uop && !f5_final && !early_sent && f5_written &&
      !f5_skip && f5_lane_count != '0 && ibuf.empty && !be_flush && !f5_done;

  always_ff @(posedge clk) begin
    if (!rst_n || be_flush || f5_done || f5_load) begin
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

  assign ibuf.dlv_hold = dlv_hold_q;

  // Enqueue the kept ops. The buffer takes every lane and the mask only counts them, so the
  // late check result reaches nothing wide. After an early release the lanes move down by one.
  logic   [IFU_OPS_MAX-1:0] keep_mask;
  fe_op_t [IFU_OPS_MAX-1:0] lane_ops;

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      keep_mask[i] = LANE_COUNT_W'(i) < f5_lane_count && keep_parcels[f5_lanes[i].offset];
    end
  end

  assign ibuf.enq_valid = rst_n && (f5_done || early_release);

  always_comb begin
    if (early_release) begin
      ibuf.enq_mask = IFU_OPS_MAX'(1);
    end else if (early_sent) begin
      ibuf.enq_mask = keep_mask >> 1;
    end else begin
      ibuf.enq_mask = keep_mask;
    end
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      ibuf.enq_ops[i] = (early_sent && i < IFU_OPS_MAX - 1) ? lane_ops[(i+1)%IFU_OPS_MAX] :
          lane_ops[i];
    end
  end

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic   [5:0] low;
      fe_op_t       op;
      low = {1'b0, f5_block.start_pc[5:1]} + 6'(f5_lanes[i].offset);

      op.pc = f5_block.start_pc;
      op.pc[5:1] = low[4:0];
      if (low[5]) begin
        op.pc[VADDR_W-1:6] = f5_block.upper_inc;
      end
      op.inst             = f5_lanes[i].inst;
      op.raw              = f5_lanes[i].raw;
      op.is_rvc           = f5_lanes[i].is_rvc;
      op.fusion           = f5_lanes[i].fusion;
      op.inst2            = f5_lanes[i].inst2;
      op.raw2             = f5_lanes[i].raw2;
      op.is_rvc2          = f5_lanes[i].is_rvc2;
      op.ftq_ptr          = f5_block.ptr;
      op.ftq_offset       = f5_lanes[i].offset;
      op.exc_valid        = f5_lanes[i].exc_valid;
      op.exc_cause        = f5_lanes[i].exc_cause;
      op.exc_second_half  = f5_lanes[i].exc_second_half;
      op.pc_from_redirect = f5_block.fault_block;
      lane_ops[i]         = op;
    end
  end

  // -------------------------------------------------------------------------
  // Stage movement
  // -------------------------------------------------------------------------

  logic f4_free;
  logic f3_free;
  logic f4_killed;
  logic f3_killed;
  logic f4_dead;
  logic f4_leave;
  logic f3_dead;
  logic f4_move;
  logic f3_move;
  logic fault_load;
  logic resp_killed;
  logic resp_take;

  assign f4_killed = killed(
      f4_block.ptr, be_flush, ifu_redirect, f5_block.ptr, override, ftq.flush.ptr
  );
  assign f3_killed = killed(f3_ptr, be_flush, ifu_redirect, f5_block.ptr, override, ftq.flush.ptr);
  assign resp_killed = killed(
      mem.resp_ptr, be_flush, ifu_redirect, f5_block.ptr, override, ftq.flush.ptr
  );

  // A copy that the other path already served is dropped at once
  assign f3_dead = f3_valid && ftq_younger(next_ptr, f3_ptr);
  assign f4_free = !f4_valid || f4_dead || f4_leave;
  assign f3_free = !f3_valid || f3_dead || f4_free;
  assign f3_move = f3_valid && f4_free && !f3_killed && !f3_dead;

  assign fault_load = fault_valid && f3_free && !be_flush;
  assign mem.resp_ready = rst_n && f3_free && !fault_valid;
  assign resp_take = mem.resp_valid && mem.resp_ready && !resp_killed;

  // -------------------------------------------------------------------------
  // F0: block selection
  // -------------------------------------------------------------------------

  ftq_ptr_t be_next_ptr;
  ftq_ptr_t ifu_next_ptr;
  logic     req_stale;
  logic     pend_killed;
  logic     take_ftq;
  logic     lookup_ready;
  logic     uop_hold;
  logic     late_lookup;
  logic     late_live;

  // Look up the fetch of an IFU redirect in the next cycle from the held fetch registers,
  // which keeps its late target off the tag SRAM address. F0 sends nothing in that cycle, so
  // the lookups stay in request order.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      late_lookup <= 1'b0;
    end else begin
      late_lookup <= ifu_redirect && mem.req_ready && cfg.uop_cache;
    end
  end

  // Hold a request while U1 cannot take its lookup, or while the late lookup takes U0. A
  // back-end flush empties U1, so its fetch never waits.
  assign uop_hold     = cfg.uop_cache && (!lookup_ready || late_lookup);

  assign be_next_ptr  = ftq_ptr_inc(ftq.flush.ptr);
  assign ifu_next_ptr = ftq_ptr_inc(f5_block.ptr);
  assign req_stale    = override && ftq_younger(ftq.req_ptr, ftq.flush.ptr);
  assign pend_killed  = override && ftq_younger(pend_ptr, ftq.flush.ptr);
  assign late_live    = late_lookup && cfg.uop_cache && !be_flush && !pend_killed;
  assign take_ftq     = !be_flush && !ifu_redirect && !pend_valid && !req_stale;

  always_comb begin
    mem.req_valid = 1'b0;
    mem.req_ptr   = ftq.req_ptr;
    mem.req_vaddr = ftq.req_start_pc;
    // An IFU redirect never meets a back-end flush, so its late target takes the last mux
    if (ifu_redirect) begin
      mem.req_valid = 1'b1;
      mem.req_ptr   = ifu_next_ptr;
      mem.req_vaddr = check_target;
    end else if (be_flush) begin
      mem.req_valid = be_fetch && !ftq.flush.target_fault;
      mem.req_ptr   = be_next_ptr;
      mem.req_vaddr = ftq.flush.target;
    end else if (pend_valid) begin
      mem.req_valid = !pend_killed && !uop_hold;
      mem.req_ptr   = pend_ptr;
      mem.req_vaddr = pend_vaddr;
    end else begin
      mem.req_valid = ftq.req_valid && !req_stale && !uop_hold;
    end
    mem.req_valid = mem.req_valid && rst_n;
  end

  assign mem.req_lookup = cfg.uop_cache;

  assign ftq.req_ready  = rst_n && mem.req_ready && take_ftq && !uop_hold;

  // Kill requests that the memory side still holds
  assign mem.kill_all   = rst_n && be_flush;
  assign mem.kill_valid = rst_n && !be_flush && (ifu_redirect || override);
  assign mem.kill_ptr   = ifu_redirect ? f5_block.ptr : ftq.flush.ptr;

  // Hold a redirect fetch that the memory side could not take
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid <= 1'b0;
    end else if (be_flush) begin
      pend_valid <= be_fetch && !ftq.flush.target_fault && !mem.req_ready;
    end else if (ifu_redirect) begin
      pend_valid <= !mem.req_ready;
    end else if (pend_valid && ((mem.req_ready && !uop_hold) || pend_killed)) begin
      pend_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (be_flush) begin
      pend_ptr   <= be_next_ptr;
      pend_vaddr <= ftq.flush.target;
    end else if (ifu_redirect) begin
      pend_ptr   <= ifu_next_ptr;
      pend_vaddr <= check_target;
    end
  end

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
  // F3: predecode
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f3_valid <= 1'b0;
    end else if (fault_load || resp_take) begin
      f3_valid <= 1'b1;
    end else if (f3_move || f3_killed || f3_dead) begin
      f3_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (fault_load) begin
      f3_ptr         <= fault_ptr;
      f3_vaddr       <= fault_vaddr;
      f3_data        <= '0;
      f3_exc_valid   <= 2'b11;
      f3_exc_cause   <= {fault_cause, fault_cause};
      f3_fault_block <= 1'b1;
      f3_global      <= 1'b0;
    end else if (resp_take) begin
      f3_ptr         <= mem.resp_ptr;
      f3_vaddr       <= mem.resp_vaddr;
      f3_data        <= mem.resp_data;
      f3_exc_valid   <= mem.resp_exc_valid;
      f3_exc_cause   <= mem.resp_exc_cause;
      f3_fault_block <= 1'b0;
      f3_global      <= mem.resp_global;
    end
  end

  parcel_t      [BLOCK_PARCELS-1:0] f3_parcels;
  parcel_info_t [BLOCK_PARCELS-1:0] f3_info;
  logic         [BLOCK_PARCELS-1:0] f3_start_plain;
  logic         [BLOCK_PARCELS-1:0] f3_start_skip;

  lvf_predecode u_predecode (
      .data       (f3_data),
      .page_offset(f3_vaddr[11:1]),
      .exc_valid  (f3_exc_valid),
      .exc_cause  (f3_exc_cause),
      .parcels    (f3_parcels),
      .info       (f3_info),
      .start_plain(f3_start_plain),
      .start_skip (f3_start_skip)
  );

  // Prepare the upper bits of the start plus and minus one for the targets
  pc_upper_t              f3_upper_inc;
  logic      [HIGH_W-1:0] f3_high_inc;
  logic      [HIGH_W-1:0] f3_high_dec;
  logic                   f3_fill_ok;

  assign f3_upper_inc = f3_vaddr[VADDR_W-1:6] + pc_upper_t'(1);
  assign f3_high_inc  = f3_vaddr[VADDR_W-1:LOW_W] + HIGH_W'(1);
  assign f3_high_dec  = f3_vaddr[VADDR_W-1:LOW_W] - HIGH_W'(1);

  // Keep windows with an exception or a page crossing out of the micro-op cache
  assign f3_fill_ok   = !f3_fault_block && f3_exc_valid == '0 && !(&f3_vaddr[11:5]);

  // -------------------------------------------------------------------------
  // F4: fusion and placement
  // -------------------------------------------------------------------------

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f4_valid <= 1'b0;
    end else if (f3_move) begin
      f4_valid <= 1'b1;
    end else if (f4_leave || f4_killed || f4_dead) begin
      f4_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (f3_move) begin
      f4_block.ptr         <= f3_ptr;
      f4_block.start_pc    <= f3_vaddr;
      f4_block.upper_inc   <= f3_upper_inc;
      f4_block.fault_block <= f3_fault_block;
      f4_block.global_page <= f3_global;
      f4_block.fill_ok     <= f3_fill_ok;
      f4_parcels           <= f3_parcels;
      f4_info              <= f3_info;
      f4_start_plain       <= f3_start_plain;
      f4_start_skip        <= f3_start_skip;
      f4_high_inc          <= f3_high_inc;
      f4_high_dec          <= f3_high_dec;
    end
  end

  // The merge skips the first parcel when the block ahead spilled into it
  logic                            f4_skip;

  lane_op_t    [  IFU_OPS_MAX-1:0] f4_lanes;
  logic        [ LANE_COUNT_W-1:0] f4_lane_count;
  parcel_chk_t [BLOCK_PARCELS-1:0] f4_chk;

  lvf_fusion u_fusion (
      .enable     (cfg.fusion),
      .skip       (f4_skip),
      .parcels    (f4_parcels),
      .info       (f4_info),
      .start_plain(f4_start_plain),
      .start_skip (f4_start_skip),
      .lanes      (f4_lanes),
      .lane_count (f4_lane_count),
      .chk        (f4_chk)
  );

  // Direct targets at every parcel. Each adds only the low bits of the block start, and picks
  // its upper bits from the start's upper bits, plus one or minus one, prepared in F3.
  logic   [   HIGH_W-1:0] start_high;
  vaddr_t [BLOCK_PARCELS-1:0] f4_target;

  assign start_high = f4_block.start_pc[VADDR_W-1:LOW_W];

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [LOW_W:0] low_sum;
      logic           negative;
      low_sum = {1'b0, f4_block.start_pc[LOW_W-1:0]} + {1'b0, f4_info[p].target_offset};
      negative = f4_info[p].target_offset[LOW_W-1];
      f4_target[p][LOW_W-1:0] = low_sum[LOW_W-1:0];
      if (low_sum[LOW_W] && !negative) begin
        f4_target[p][VADDR_W-1:LOW_W] = f4_high_inc;
      end else if (!low_sum[LOW_W] && negative) begin
        f4_target[p][VADDR_W-1:LOW_W] = f4_high_dec;
      end else begin
        f4_target[p][VADDR_W-1:LOW_W] = start_high;
      end
    end
  end

  // -------------------------------------------------------------------------
  // Micro-op path: lookup beside the window request, U3 view and merge
  // -------------------------------------------------------------------------

  // The fetch of an IFU redirect is looked up in the next cycle
  logic     lookup_valid;
  ftq_ptr_t lookup_ptr;
  vaddr_t   lookup_vaddr;

  assign lookup_valid = late_live ||
      (mem.req_valid && mem.req_ready && cfg.uop_cache && !ifu_redirect);

  always_comb begin
    if (be_flush) begin
      lookup_ptr   = be_next_ptr;
      lookup_vaddr = ftq.flush.target;
    end else if (pend_valid || late_lookup) begin
      lookup_ptr   = pend_ptr;
      lookup_vaddr = pend_vaddr;
    end else begin
      lookup_ptr   = ftq.req_ptr;
      lookup_vaddr = ftq.req_start_pc;
    end
  end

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
      .lookup_ptr  (lookup_ptr),
      .lookup_vaddr(lookup_vaddr),
      .kill_all    (mem.kill_all),
      .kill_valid  (mem.kill_valid),
      .kill_ptr    (mem.kill_ptr),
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

  assign u3_killed = killed(u3_ptr, be_flush, ifu_redirect, f5_block.ptr, override, ftq.flush.ptr);
  assign mem.uop_valid = rst_n && u3_valid && u3_decide && !u3_killed;
  assign mem.uop_ptr = u3_ptr;
  assign mem.uop_hit = u3_take;

  lvf_fetch_merge u_merge (
      .clk         (clk),
      .rst_n       (rst_n),
      .be_flush    (be_flush),
      .flush_ptr   (ftq.flush.ptr),
      .ifu_redirect(ifu_redirect),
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

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f5_valid    <= 1'b0;
      f5_written  <= 1'b0;
      f5_final    <= 1'b0;
      f5_fresh    <= 1'b0;
      f5_from_uop <= 1'b0;
    end else if (f5_load) begin
      f5_valid    <= 1'b1;
      f5_written  <= ftq.chk_written;
      f5_final    <= ftq.chk_final;
      f5_fresh    <= !override_f4 || s3_f4;
      f5_from_uop <= u3_take;
    end else if (f5_done || be_flush) begin
      f5_valid <= 1'b0;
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
      f5_pred       <= s3_f4 ? s3_pred : ftq.chk_pred;
      f5_ras_top    <= ftq.chk_ras_top;
    end else if (f5_capture) begin
      f5_block      <= f4_block;
      f5_skip       <= f4_skip;
      f5_chk        <= f4_chk;
      f5_target     <= f4_target;
      f5_lanes      <= f4_lanes;
      f5_lane_count <= f4_lane_count;
      f5_pred       <= s3_f4 ? s3_pred : ftq.chk_pred;
      f5_ras_top    <= ftq.chk_ras_top;
    end else begin
      if (f5_valid && !f5_final) begin
        f5_pred    <= s3_f5 ? s3_pred : ftq.chk_pred;
        f5_ras_top <= ftq.chk_ras_top;
      end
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
