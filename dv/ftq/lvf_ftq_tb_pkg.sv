// FTQ reference model

package lvf_ftq_tb_pkg;

  import lvf_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_bpu_pkg::*;

  localparam int unsigned SLOTS = FTQ_ENTRIES;

  // Offset of the random streams
  localparam longint unsigned RNG_OFFSET = 64'h2545_F491_4F6C_DD1D;

  typedef enum logic [1:0] {
    CS_EMPTY     = 2'd0,
    CS_VALID     = 2'd1,
    CS_COMMITTED = 2'd2
  } commit_state_e;

  typedef enum logic [1:0] {
    HIT_MISS  = 2'd0,
    HIT_HIT   = 2'd1,
    HIT_FALSE = 2'd2
  } hit_state_e;

  // Inputs of one cycle
  typedef struct {
    logic          rst_n;
    logic          enq_valid;
    block_pred_t   enq_pred;
    bpu_snapshot_t enq_snapshot;
    logic          s2_valid;
    logic          s2_override;
    ftq_ptr_t      s2_ptr;
    block_pred_t   s2_pred;
    ftb_entry_t    s2_ftb_entry;
    logic          s3_valid;
    logic          s3_override;
    ftq_ptr_t      s3_ptr;
    block_pred_t   s3_pred;
    ftb_entry_t    s3_ftb_entry;
    bpu_meta_t     s3_meta;
    logic          req_ready;
    ftq_ptr_t      chk_ptr;
    logic          wb_valid;
    ftq_ptr_t      wb_ptr;
    pd_block_t     wb_pd;
    logic [15:0]   wb_op_valid;
    logic          wb_redirect;
    logic [2:0]    wb_reason;
    offset_t       wb_offset;
    logic          wb_taken;
    vaddr_t        wb_target;
    logic          wb_false_hit;
    logic          head_consume;
    logic          head_valid_seen;
    be_redirect_t  be;
    logic [7:0]    cm_valid;
    ftq_ptr_t      cm_ptr [8];
    offset_t       cm_offset [8];
    logic [5:0]    pcr_idx [4];
    logic          pf_ready;
  } ftq_in_t;

  // What the inputs of one cycle do
  typedef struct {
    logic        be;
    logic        ifu_redirect;
    logic        redirect;
    ftq_ptr_t    redirect_ptr;
    offset_t     resolved;
    logic        mispredict_like;
    logic        taken;
    vaddr_t      target;
    pd_block_t   pd;
    logic [15:0] keep;
    block_pred_t new_pred;
    logic        wb_accept;
    logic        s3_override;
    logic        s2_override;
    logic        override;
    ftq_ptr_t    override_ptr;
    block_pred_t override_pred;
    logic        s3_live;
    logic        s2_live;
    logic        enq;
    logic        req_fire;
    logic        pf_fire;
    logic        consume;
    logic        fused_mapped;
  } events_t;

  // Expected outputs of one cycle; a field is compared only when its check flag is set
  typedef struct {
    logic          enq_ready;
    ftq_ptr_t      enq_ptr;
    logic          kill;
    logic          flush_valid;
    fetch_flush_t  flush;
    logic          flush_check_fault;
    logic          req_valid;
    ftq_ptr_t      req_ptr;
    vaddr_t        req_start_pc;
    logic          chk_written;
    logic          chk_final;
    logic          chk_final_known;
    block_pred_t   chk_pred;
    logic          head_complete;
    logic          head_shown;
    logic          pf_valid;
    ftq_ptr_t      pf_ptr;
    vaddr_t        pf_start_pc;
    logic          pcr_check [4];
    block_pred_t   pcr_pred [4];
  } expect_t;

  // Clear a record. A default of '0 does not reach the enum fields inside packed members, so
  // these members are cleared by name.
  function automatic ftq_in_t in_clear();
    return '{enq_pred: block_pred_t'(0), enq_snapshot: bpu_snapshot_t'(0),
             s2_pred: block_pred_t'(0), s2_ftb_entry: ftb_entry_t'(0), s3_pred: block_pred_t'(0),
             s3_ftb_entry: ftb_entry_t'(0), s3_meta: bpu_meta_t'(0), wb_pd: pd_block_t'(0),
             be: be_redirect_t'(0), default: '0};
  endfunction

  function automatic events_t events_clear();
    return '{pd: pd_block_t'(0), new_pred: block_pred_t'(0), override_pred: block_pred_t'(0),
             default: '0};
  endfunction

  function automatic expect_t expect_clear();
    return '{flush: fetch_flush_t'(0), chk_pred: block_pred_t'(0),
             pcr_pred: '{default: block_pred_t'(0)}, default: '0};
  endfunction

  function automatic logic canonical_target(logic [XLEN-1:0] target, fetch_ctx_t ctx);
    if (ctx.priv == PRIV_M || ctx.satp_mode == SATP_BARE) return target[63:48] == '0;
    if (ctx.satp_mode == SATP_SV39) return (&target[63:38]) || (target[63:38] == '0);
    return (&target[63:47]) || (target[63:47] == '0);
  endfunction

  class ftq_model;
    int unsigned entries;
    longint unsigned cycle;

    // Pointers
    ftq_ptr_t bpu_ptr;
    ftq_ptr_t pf_ptr;
    ftq_ptr_t ifu_ptr;
    ftq_ptr_t wb_ptr;
    ftq_ptr_t commit_ptr;
    logic     early_sent;

    // Sub-queues and state queues
    block_pred_t   pred [SLOTS];
    bpu_snapshot_t snapshot [SLOTS];
    pd_block_t     pd [SLOTS];
    commit_state_e cstate [SLOTS][BLOCK_PARCELS];
    hit_state_e    hit [SLOTS];
    logic          hit_known [SLOTS];
    logic          sent [SLOTS];
    logic          final_flag [SLOTS];
    logic          final_known [SLOTS];
    logic [15:0]   mispredict [SLOTS];
    logic          resolved [SLOTS];
    logic          resolved_taken [SLOTS];
    offset_t       resolved_offset [SLOTS];
    vaddr_t        resolved_target [SLOTS];
    ftb_entry_t    ftb_entry [SLOTS];
    logic          ftb_written [SLOTS];
    bpu_meta_t     meta [SLOTS];
    logic          meta_written [SLOTS];
    longint unsigned enq_cycle [SLOTS];
    logic          array_written [SLOTS];
    logic          array_written_next [SLOTS];
    int unsigned   alloc [SLOTS];

    // Registered outputs
    bpu_restart_t  restart_q;
    logic          restart_mispredict_like;
    logic [5:0]    pcr_q [4];

    // Allocation ledger: 0 live, 1 consumed, 2 killed
    byte           alloc_state[int unsigned];
    int unsigned   next_alloc;
    int unsigned   consumed_total;
    int unsigned   consumed_empty;

    function new(int unsigned entries);
      this.entries = entries;
      next_alloc   = 0;
      reset();
    endfunction

    // Pointer arithmetic at this size

    function int unsigned seq(ftq_ptr_t ptr);
      return (ptr.wrap ? entries : 0) + (ptr.idx % entries);
    endfunction

    function ftq_ptr_t from_seq(int unsigned value);
      ftq_ptr_t ptr;
      value    = value % (2 * entries);
      ptr.wrap = value >= entries;
      ptr.idx  = FTQ_IDX_W'(value % entries);
      return ptr;
    endfunction

    function ftq_ptr_t inc(ftq_ptr_t ptr);
      return from_seq(seq(ptr) + 1);
    endfunction

    function int unsigned distance(ftq_ptr_t newer, ftq_ptr_t older);
      return (seq(newer) + 2 * entries - seq(older)) % (2 * entries);
    endfunction

    function int unsigned slot(ftq_ptr_t ptr);
      return ptr.idx % entries;
    endfunction

    function int unsigned live_count();
      return distance(bpu_ptr, commit_ptr);
    endfunction

    function logic in_window(ftq_ptr_t ptr, ftq_ptr_t low, ftq_ptr_t high);
      return distance(ptr, low) < distance(high, low);
    endfunction

    function logic is_live(ftq_ptr_t ptr);
      return in_window(ptr, commit_ptr, bpu_ptr);
    endfunction

    // Return 1 when a is younger than b, both taken from commit_ptr
    function logic younger(ftq_ptr_t a, ftq_ptr_t b);
      return distance(a, commit_ptr) > distance(b, commit_ptr);
    endfunction

    function ftq_ptr_t older_of(ftq_ptr_t a, ftq_ptr_t b);
      return younger(a, b) ? b : a;
    endfunction

    // Return the live pointer that uses a slot, or the slot is free
    function logic slot_live(int unsigned index, output ftq_ptr_t ptr);
      int unsigned offset;
      offset = (index + entries - slot(commit_ptr)) % entries;
      ptr    = from_seq(seq(commit_ptr) + offset);
      return offset < live_count();
    endfunction

    function void reset();
      bpu_ptr    = '0;
      pf_ptr     = '0;
      ifu_ptr    = '0;
      wb_ptr     = '0;
      commit_ptr = '0;
      early_sent = 1'b0;
      for (int index = 0; index < SLOTS; index++) begin
        for (int offset = 0; offset < BLOCK_PARCELS; offset++) cstate[index][offset] = CS_EMPTY;
        hit[index]          = HIT_MISS;
        hit_known[index]    = 1'b1;
        sent[index]         = 1'b0;
        final_flag[index]   = 1'b0;
        final_known[index]  = 1'b1;
        resolved[index]     = 1'b0;
        mispredict[index]   = '0;
        ftb_written[index]  = 1'b0;
        meta_written[index] = 1'b0;
      end
      restart_q         = '0;
      for (int port = 0; port < 4; port++) pcr_q[port] = '0;
      for (int index = 0; index < SLOTS; index++) array_written[index] = 1'b0;
      foreach (alloc_state[id]) if (alloc_state[id] == 0) alloc_state[id] = 2;
    endfunction

    function logic enq_ready();
      return (live_count() < entries - 1) || (early_sent && live_count() < entries);
    endfunction

    function logic req_valid();
      return younger(bpu_ptr, ifu_ptr) && !sent[slot(ifu_ptr)];
    endfunction

    function logic pf_valid();
      return younger(bpu_ptr, pf_ptr);
    endfunction

    // The head is shown once complete, one cycle later when its predictor entry or meta was just written
    function logic head_shown();
      return head_complete() && !array_written[slot(commit_ptr)];
    endfunction

    function logic head_complete();
      int index;
      if (!younger(wb_ptr, commit_ptr)) return 1'b0;
      index = slot(commit_ptr);
      for (int offset = 0; offset < BLOCK_PARCELS; offset++) begin
        if (cstate[index][offset] == CS_VALID) return 1'b0;
      end
      return 1'b1;
    endfunction

    function logic chk_written(ftq_ptr_t ptr);
      return in_window(ptr, commit_ptr, bpu_ptr);
    endfunction

    function logic written_back(ftq_ptr_t ptr);
      return in_window(ptr, commit_ptr, wb_ptr);
    endfunction

    // Decode what this cycle's inputs do, from the state at the start of the cycle
    function events_t decode(ftq_in_t in);
      events_t ev;
      ev = events_clear();

      ev.be = in.be.valid && is_live(in.be.ptr);
      ev.s3_live = in.s3_valid && is_live(in.s3_ptr);
      ev.s2_live = in.s2_valid && is_live(in.s2_ptr);

      // A writeback younger than an override, or than a back-end redirect, is dropped
      ev.wb_accept = in.wb_valid && chk_written(in.wb_ptr) && !(ev.be && !younger(in.be.ptr, in.wb_ptr));
      if (!ev.be && ev.s3_live && in.s3_override && younger(in.wb_ptr, in.s3_ptr)) ev.wb_accept = 1'b0;
      else if (!ev.be && !(ev.s3_live && in.s3_override) && ev.s2_live && in.s2_override
               && younger(in.wb_ptr, in.s2_ptr))
        ev.wb_accept = 1'b0;
      ev.ifu_redirect = ev.wb_accept && in.wb_redirect && !in.be.valid;
      ev.redirect = ev.be || ev.ifu_redirect;

      if (ev.redirect) begin
        offset_t offset;
        int unsigned length;
        ev.redirect_ptr = ev.be ? in.be.ptr : in.wb_ptr;
        ev.pd           = ev.be ? pd[slot(in.be.ptr)] : in.wb_pd;
        offset          = ev.be ? in.be.offset : in.wb_offset;
        ev.mispredict_like = !ev.be || in.be.kind == REDIRECT_MISPREDICT;
        ev.resolved = offset;
        if (ev.mispredict_like && ev.pd.fused_jump[offset] && offset <= 13) begin
          ev.resolved     = offset + 4'd2;
          ev.fused_mapped = 1'b1;
        end
        ev.target = ev.be ? vaddr_t'(in.be.target) : in.wb_target;
        ev.taken  = ev.be ? (in.be.kind == REDIRECT_MISPREDICT && in.be.taken) : in.wb_taken;
        ev.new_pred = pred[slot(ev.redirect_ptr)];
        ev.new_pred.next_pc = ev.target;
        ev.new_pred.taken = ev.taken;
        ev.new_pred.taken_offset = ev.resolved;
        ev.new_pred.taken_is_rvc = ev.pd.is_rvc[ev.resolved];
        length = ev.pd.is_rvc[ev.resolved] ? 1 : 2;
        for (int k = 0; k < BLOCK_PARCELS; k++) begin
          ev.keep[k] = ev.mispredict_like ? (k <= ev.resolved) : (k < ev.resolved);
        end
        ev.new_pred.fall_through = ev.mispredict_like ? block_end_t'(ev.resolved + length)
                                                      : block_end_t'(ev.resolved);
      end

      ev.s3_override = !ev.redirect && ev.s3_live && in.s3_override;
      ev.s2_override = !ev.redirect && !ev.s3_override && ev.s2_live && in.s2_override;
      ev.override = ev.s3_override || ev.s2_override;
      if (ev.s3_override) begin
        ev.override_ptr  = in.s3_ptr;
        ev.override_pred = in.s3_pred;
      end else if (ev.s2_override) begin
        ev.override_ptr  = in.s2_ptr;
        ev.override_pred = in.s2_pred;
      end

      ev.enq      = in.enq_valid && enq_ready() && !ev.redirect && !ev.override;
      ev.req_fire = req_valid() && in.req_ready;
      ev.pf_fire  = pf_valid() && in.pf_ready;
      ev.consume  = in.head_consume && in.head_valid_seen && head_complete();
      return ev;
    endfunction

    // Outputs expected in this cycle
    function expect_t outputs(ftq_in_t in, events_t ev);
      expect_t ex;
      ftq_ptr_t live_ptr;
      ex = expect_clear();
      ex.enq_ready = enq_ready();
      ex.enq_ptr   = bpu_ptr;
      ex.kill      = ev.redirect;
      if (ev.be) begin
        ex.flush_valid         = 1'b1;
        ex.flush.valid         = 1'b1;
        ex.flush.backend       = 1'b1;
        ex.flush.ptr           = in.be.ptr;
        ex.flush.refetch       = 1'b1;
        ex.flush.target        = vaddr_t'(in.be.target);
        ex.flush.target_fault  = !canonical_target(in.be.target, in.be.ctx);
        ex.flush.target_cause  = (in.be.ctx.priv == PRIV_M || in.be.ctx.satp_mode == SATP_BARE) ? EXC_INST_ACCESS
                                                                                                 : EXC_INST_PAGE;
        ex.flush_check_fault   = 1'b1;
      end else if (ev.override) begin
        ex.flush_valid   = 1'b1;
        ex.flush.valid   = 1'b1;
        ex.flush.backend = 1'b0;
        ex.flush.ptr     = ev.override_ptr;
        ex.flush.refetch = 1'b0;
      end
      ex.req_valid    = req_valid();
      ex.req_ptr      = ifu_ptr;
      ex.req_start_pc = pred[slot(ifu_ptr)].start_pc;
      ex.chk_written  = chk_written(in.chk_ptr);
      ex.chk_final    = ex.chk_written && final_flag[slot(in.chk_ptr)];
      ex.chk_final_known = !ex.chk_written || final_known[slot(in.chk_ptr)];
      ex.chk_pred     = pred[slot(in.chk_ptr)];
      ex.head_complete = head_complete();
      ex.head_shown    = head_shown();
      ex.pf_valid     = pf_valid();
      ex.pf_ptr       = pf_ptr;
      ex.pf_start_pc  = pred[slot(pf_ptr)].start_pc;
      for (int port = 0; port < 4; port++) begin
        ex.pcr_check[port] = slot_live(pcr_q[port] % entries, live_ptr);
        ex.pcr_pred[port]  = pred[pcr_q[port] % entries];
      end
      return ex;
    endfunction

    // Write a stage result; the prediction, the predictor entry or both
    function void write_result(ftq_ptr_t ptr, logic write_pred, logic write_entry, logic is_s3,
                               block_pred_t new_pred, ftb_entry_t entry, bpu_meta_t new_meta,
                               logic hit_from_entry);
      int index;
      index = slot(ptr);
      if (write_pred) begin
        pred[index]      = new_pred;
        if (is_s3) begin
          final_flag[index]  = 1'b1;
          final_known[index] = 1'b1;
        end
      end
      if (write_entry) begin
        array_written_next[index] = 1'b1;
        ftb_entry[index]   = entry;
        ftb_written[index] = 1'b1;
        if (hit_from_entry) begin
          if (hit[index] != HIT_FALSE) begin
            hit[index]       = new_pred.ftb_hit ? HIT_HIT : HIT_MISS;
            hit_known[index] = 1'b1;
          end
        end else begin
          hit_known[index] = 1'b0;
        end
        if (is_s3) begin
          meta[index]         = new_meta;
          meta_written[index] = 1'b1;
        end
      end
    endfunction

    function void kill_younger(ftq_ptr_t ptr);
      ftq_ptr_t walk;
      walk = inc(ptr);
      while (younger(bpu_ptr, walk)) begin
        if (alloc_state.exists(alloc[slot(walk)]) && alloc_state[alloc[slot(walk)]] == 0)
          alloc_state[alloc[slot(walk)]] = 2;
        walk = inc(walk);
      end
    endfunction

    // Move the state to the next cycle
    function void update(ftq_in_t in, events_t ev);
      ftq_ptr_t next_bpu;
      ftq_ptr_t next_ifu;
      ftq_ptr_t next_pf;
      ftq_ptr_t next_wb;
      ftq_ptr_t next_commit;
      logic     next_early;
      logic     s3_writes_entry;
      bpu_restart_t next_restart;

      cycle++;
      for (int index = 0; index < SLOTS; index++) array_written_next[index] = 1'b0;
      if (!in.rst_n) begin
        reset();
        array_written = array_written_next;
        return;
      end

      // s3 and s2 results
      s3_writes_entry = 1'b0;
      if (ev.s3_live) begin
        if (ev.redirect) begin
          if (younger(in.s3_ptr, ev.redirect_ptr)) begin
          end else if (in.s3_ptr == ev.redirect_ptr || in.s3_override) begin
            write_result(in.s3_ptr, 1'b0, 1'b1, 1'b1, in.s3_pred, in.s3_ftb_entry, in.s3_meta, 1'b0);
            s3_writes_entry = 1'b1;
            if (in.s3_ptr != ev.redirect_ptr) final_known[slot(in.s3_ptr)] = 1'b0;
          end else begin
            write_result(in.s3_ptr, 1'b1, 1'b1, 1'b1, in.s3_pred, in.s3_ftb_entry, in.s3_meta, 1'b1);
            s3_writes_entry = 1'b1;
          end
        end else begin
          write_result(in.s3_ptr, 1'b1, 1'b1, 1'b1, in.s3_pred, in.s3_ftb_entry, in.s3_meta, 1'b1);
          s3_writes_entry = 1'b1;
        end
      end
      if (ev.s2_live) begin
        if (ev.redirect) begin
          if (younger(in.s2_ptr, ev.redirect_ptr)) begin
          end else if (in.s2_ptr == ev.redirect_ptr || in.s2_override) begin
            if (!s3_writes_entry)
              write_result(in.s2_ptr, 1'b0, 1'b1, 1'b0, in.s2_pred, in.s2_ftb_entry, '0, 1'b0);
          end else begin
            write_result(in.s2_ptr, 1'b1, !s3_writes_entry, 1'b0, in.s2_pred, in.s2_ftb_entry, '0, 1'b1);
          end
        end else if (!ev.s3_override) begin
          write_result(in.s2_ptr, 1'b1, !s3_writes_entry, 1'b0, in.s2_pred, in.s2_ftb_entry, '0, 1'b1);
        end
      end

      // Writeback
      if (ev.wb_accept) begin
        int index;
        index = slot(in.wb_ptr);
        pd[index] = in.wb_pd;
        for (int offset = 0; offset < BLOCK_PARCELS; offset++) begin
          cstate[index][offset] = in.wb_op_valid[offset] ? CS_VALID : CS_EMPTY;
        end
        if (in.wb_false_hit) begin
          hit[index]       = HIT_FALSE;
          hit_known[index] = 1'b1;
        end
      end

      // Commit lanes
      for (int lane = 0; lane < COMMIT_LANES; lane++) begin
        if (in.cm_valid[lane] && cstate[in.cm_ptr[lane].idx % entries][in.cm_offset[lane]] == CS_VALID)
          cstate[in.cm_ptr[lane].idx % entries][in.cm_offset[lane]] = CS_COMMITTED;
      end

      // Pointers
      next_bpu    = bpu_ptr;
      next_ifu    = ifu_ptr;
      next_pf     = pf_ptr;
      next_wb     = ev.wb_accept ? inc(in.wb_ptr) : wb_ptr;
      next_commit = commit_ptr;
      next_early  = early_sent;

      if (ev.req_fire) begin
        sent[slot(ifu_ptr)] = 1'b1;
        next_ifu = inc(ifu_ptr);
      end
      if (ev.pf_fire) next_pf = inc(pf_ptr);

      // Enqueue
      if (ev.enq) begin
        int index;
        index = slot(bpu_ptr);
        pred[index]        = in.enq_pred;
        snapshot[index]    = in.enq_snapshot;
        for (int offset = 0; offset < BLOCK_PARCELS; offset++) cstate[index][offset] = CS_EMPTY;
        hit[index]         = HIT_MISS;
        hit_known[index]   = 1'b1;
        sent[index]        = early_sent;
        final_flag[index]  = 1'b0;
        final_known[index] = 1'b1;
        mispredict[index]  = '0;
        resolved[index]    = 1'b0;
        ftb_written[index] = 1'b0;
        meta_written[index] = 1'b0;
        enq_cycle[index]   = cycle;
        alloc[index]       = next_alloc;
        alloc_state[next_alloc] = 0;
        next_alloc++;
        next_bpu = inc(bpu_ptr);
        if (early_sent && ifu_ptr == bpu_ptr) next_ifu = next_bpu;
        next_early = 1'b0;
      end

      // Override
      if (ev.override) begin
        int index;
        index = slot(ev.override_ptr);
        kill_younger(ev.override_ptr);
        next_bpu   = inc(ev.override_ptr);
        next_ifu   = older_of(next_ifu, next_bpu);
        next_pf    = older_of(next_pf, next_bpu);
        next_wb    = older_of(next_wb, next_bpu);
        next_early = 1'b0;
      end

      // Redirect
      next_restart = '0;
      if (ev.redirect) begin
        int index;
        index = slot(ev.redirect_ptr);
        kill_younger(ev.redirect_ptr);
        for (int offset = 0; offset < BLOCK_PARCELS; offset++) begin
          if (!ev.keep[offset]) begin
            cstate[index][offset] = CS_EMPTY;
            mispredict[index][offset] = 1'b0;
          end
        end
        if (ev.mispredict_like) mispredict[index][ev.resolved] = 1'b1;
        pred[index]            = ev.new_pred;
        final_flag[index]      = 1'b1;
        final_known[index]     = 1'b1;
        resolved[index]        = 1'b1;
        resolved_taken[index]  = ev.taken;
        resolved_offset[index] = ev.resolved;
        resolved_target[index] = ev.target;
        next_bpu   = inc(ev.redirect_ptr);
        next_ifu   = next_bpu;
        next_pf    = next_bpu;
        next_wb    = next_bpu;
        next_early = 1'b1;

        next_restart.valid       = 1'b1;
        next_restart.backend     = ev.be;
        next_restart.ptr         = ev.redirect_ptr;
        next_restart.target      = ev.target;
        next_restart.snapshot    = snapshot[index];
        next_restart.pred        = ev.new_pred;
        next_restart.cfi_offset  = ev.resolved;
        next_restart.cfi_valid   = ev.mispredict_like && ev.pd.cfi_kind[ev.resolved] != CFI_NONE;
        next_restart.cfi_taken   = ev.new_pred.taken;
        next_restart.cfi_kind    = ev.pd.cfi_kind[ev.resolved];
        next_restart.cfi_is_call = ev.pd.is_call[ev.resolved];
        next_restart.cfi_is_ret  = ev.pd.is_ret[ev.resolved];
        next_restart.cfi_is_rvc  = ev.pd.is_rvc[ev.resolved];
        next_restart.cfi_pc      = ev.new_pred.start_pc + vaddr_t'(2 * ev.resolved);
      end

      // Consume
      if (ev.consume) begin
        int unsigned id;
        id = alloc[slot(commit_ptr)];
        consumed_total++;
        if (!head_has_ops()) consumed_empty++;
        alloc_state[id] = 1;
        next_commit = inc(commit_ptr);
      end

      // Keep pf_ptr at or ahead of ifu_ptr
      bpu_ptr    = next_bpu;
      commit_ptr = next_commit;
      if (younger(next_ifu, next_pf)) next_pf = next_ifu;
      ifu_ptr    = next_ifu;
      pf_ptr     = next_pf;
      wb_ptr     = next_wb;
      early_sent = next_early;

      array_written     = array_written_next;
      restart_q         = next_restart;
      restart_mispredict_like = ev.mispredict_like;
      for (int port = 0; port < 4; port++) pcr_q[port] = in.pcr_idx[port];
    endfunction

    function logic head_has_ops();
      int index;
      index = slot(commit_ptr);
      for (int offset = 0; offset < BLOCK_PARCELS; offset++) begin
        if (cstate[index][offset] == CS_COMMITTED) return 1'b1;
      end
      return 1'b0;
    endfunction

    // Check the pointer order of the model itself
    function string order_error();
      if (distance(bpu_ptr, commit_ptr) > entries) return "more than ENTRIES live";
      if (distance(wb_ptr, commit_ptr) > distance(ifu_ptr, commit_ptr)) return "ifu_wb_ptr ahead of ifu_ptr";
      if (distance(ifu_ptr, commit_ptr) > distance(bpu_ptr, commit_ptr)) return "ifu_ptr ahead of bpu_ptr";
      if (distance(ifu_ptr, commit_ptr) > distance(pf_ptr, commit_ptr)) return "pf_ptr behind ifu_ptr";
      if (distance(pf_ptr, commit_ptr) > distance(bpu_ptr, commit_ptr)) return "pf_ptr ahead of bpu_ptr";
      return "";
    endfunction
  endclass

endpackage
