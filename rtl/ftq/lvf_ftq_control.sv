// FTQ pointers and arbitration

module lvf_ftq_control
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,

    // BPU
    input  logic     enq_valid,
    output logic     enq_ready,
    input  logic     s2_valid,
    input  logic     s2_override,
    input  ftq_ptr_t s2_ptr,
    input  logic     s3_valid,
    input  logic     s3_override,
    input  ftq_ptr_t s3_ptr,

    // Back-end redirect
    input logic     be_valid,
    input ftq_ptr_t be_ptr,

    // IFU
    input  logic     req_fire,
    input  logic     wb_valid,
    input  logic     wb_redirect,
    input  ftq_ptr_t wb_ptr,
    input  ftq_ptr_t chk_ptr,
    output logic     chk_written,

    // Prefetch
    input logic pf_fire,

    // Sent flags at ifu_ptr and at the entry after it
    input logic sent_at_ifu,
    input logic sent_after_ifu,

    // Commit head
    input  logic head_ready,
    input  logic head_consume,
    output logic head_valid,

    // Pointers
    output ftq_ptr_t                 bpu_ptr,
    output ftq_ptr_t                 pf_ptr,
    output ftq_ptr_t                 ifu_ptr,
    output ftq_ptr_t                 ifu_wb_ptr,
    output ftq_ptr_t                 commit_ptr,
    output logic     [FTQ_IDX_W-1:0] commit_next_idx,
    output logic                     early_sent,
    output logic                     fetch_pending,
    output logic                     prefetch_pending,
    output logic     [FTQ_IDX_W-1:0] ifu_after_idx,
    output logic     [FTQ_IDX_W-1:0] pf_after_idx,
    output logic                     pf_step,

    // Registered requests
    output logic req_valid,
    output logic pf_req_valid,

    // Events taken this cycle
    output logic     enq_fire,
    output logic     early_send_consume,
    output logic     be_fire,
    output logic     be_flush_fire,
    output logic     ifu_redirect_fire,
    output logic     redirect_fire,
    output ftq_ptr_t redirect_ptr,
    output logic     s3_override_fire,
    output logic     s2_override_fire,
    output logic     override_fire,
    output ftq_ptr_t override_ptr,
    output logic     override_from_s3,
    output logic     s3_data_write,
    output logic     s2_data_write,
    output logic     s3_pred_write,
    output logic     s2_pred_write,
    output logic     wb_accept,
    output logic     consume
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned POS_W = IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  // Pointer arithmetic on the low index bits
  function automatic pos_t ptr_pos(ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  function automatic ftq_ptr_t ptr_from_pos(pos_t pos);
    ftq_ptr_t ptr;
    ptr = '0;
    ptr.wrap = pos[IDX_W];
    ptr.idx[IDX_W-1:0] = pos[IDX_W-1:0];
    return ptr;
  endfunction

  function automatic ftq_ptr_t ptr_inc(ftq_ptr_t ptr);
    return ptr_from_pos(ptr_pos(ptr) + pos_t'(1));
  endfunction

  ftq_ptr_t bpu_ptr_q;
  ftq_ptr_t pf_ptr_q;
  ftq_ptr_t ifu_ptr_q;
  ftq_ptr_t ifu_wb_ptr_q;
  ftq_ptr_t commit_ptr_q;
  logic     early_sent_q;

  assign bpu_ptr    = bpu_ptr_q;
  assign pf_ptr     = pf_ptr_q;
  assign ifu_ptr    = ifu_ptr_q;
  assign ifu_wb_ptr = ifu_wb_ptr_q;
  assign commit_ptr = commit_ptr_q;
  assign early_sent = early_sent_q;

  // Keep the live slots, [commit_ptr, bpu_ptr), in flops beside the
  // pointers, because the back-end redirect checks its pointer against them
  // straight from the port. The sent slots, [commit_ptr, ifu_ptr), are
  // decoded from the pointer flops, which keeps the request handshake, the
  // last input to arrive, off 64 more flops.
  logic [  IDX_W-1:0] commit_idx;
  logic [  IDX_W-1:0] ifu_idx;
  logic [ENTRIES-1:0] slot_live_q;
  logic [ENTRIES-1:0] slot_sent;
  logic [ENTRIES-1:0] slot_live_next;
  logic               sent_wraps;
  logic               sent_full;

  assign commit_idx = commit_ptr_q.idx[IDX_W-1:0];
  assign ifu_idx    = ifu_ptr_q.idx[IDX_W-1:0];
  assign sent_wraps = ifu_idx < commit_idx;
  assign sent_full  = ifu_idx == commit_idx && ifu_ptr_q.wrap != commit_ptr_q.wrap;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic from_commit;
      logic below_ifu;
      from_commit = IDX_W'(e) >= commit_idx;
      below_ifu = IDX_W'(e) < ifu_idx;
      slot_sent[e] = sent_full || (sent_wraps ? (from_commit || below_ifu) :
          (from_commit && below_ifu));
    end
  end

  // One slot as a mask
  function automatic logic [ENTRIES-1:0] slot_of(logic [IDX_W-1:0] slot);
    logic [ENTRIES-1:0] slots;
    slots = '0;
    slots[slot] = 1'b1;
    return slots;
  endfunction

  // Slots from first through last, going round the end of the queue
  function automatic logic [ENTRIES-1:0] slots_through(logic [IDX_W-1:0] last,
                                                       logic [IDX_W-1:0] first);
    logic [ENTRIES-1:0] from_first;
    logic [ENTRIES-1:0] to_last;
    for (int e = 0; e < ENTRIES; e++) begin
      from_first[e] = IDX_W'(e) >= first;
      to_last[e]    = IDX_W'(e) <= last;
    end
    return (last >= first) ? (from_first & to_last) : (from_first | to_last);
  endfunction

  // The entry at a slot carries commit_ptr's wrap flag from commit_ptr on
  function automatic logic wrap_matches(ftq_ptr_t ptr, ftq_ptr_t base);
    logic from_base;
    from_base = ptr.idx[IDX_W-1:0] >= base.idx[IDX_W-1:0];
    return ptr.wrap == (from_base ? base.wrap : !base.wrap);
  endfunction

  function automatic logic in_slots(ftq_ptr_t ptr, logic [ENTRIES-1:0] slots, ftq_ptr_t base);
    return slots[ptr.idx[IDX_W-1:0]] && wrap_matches(ptr, base);
  endfunction

  // Order two pointers that lie less than one queue length apart
  function automatic logic younger(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx[IDX_W-1:0] > b.idx[IDX_W-1:0]) :
        (a.idx[IDX_W-1:0] < b.idx[IDX_W-1:0]);
  endfunction

  // Order a pointer against an older one up to one queue length behind it.
  // Equal slots with unlike wrap flags are then a full queue length apart.
  function automatic logic beyond(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx[IDX_W-1:0] > b.idx[IDX_W-1:0]) :
        (a.idx[IDX_W-1:0] <= b.idx[IDX_W-1:0]);
  endfunction

  // Occupancy and the reserve entry, by slot and wrap compares
  logic [IDX_W-1:0] bpu_idx;
  logic             queue_full;
  logic             queue_last;

  assign bpu_idx    = bpu_ptr_q.idx[IDX_W-1:0];
  assign queue_full = bpu_idx == commit_idx && bpu_ptr_q.wrap != commit_ptr_q.wrap;
  assign queue_last = IDX_W'(bpu_idx + IDX_W'(1)) == commit_idx;
  assign enq_ready  = rst_n && !queue_full && (!queue_last || early_sent_q);

  assign fetch_pending = rst_n && (ifu_ptr_q != bpu_ptr_q);
  assign prefetch_pending = rst_n && (pf_ptr_q != bpu_ptr_q);
  assign chk_written = rst_n && in_slots(chk_ptr, slot_live_q, commit_ptr_q);
  assign head_valid = rst_n && (commit_ptr_q != ifu_wb_ptr_q) && head_ready;

  // Back-end redirect, for a live entry
  assign be_fire = rst_n && be_valid && in_slots(be_ptr, slot_live_q, commit_ptr_q);

  // Give the fetch flush its own copy of the back-end fire, so that the FTQ's
  // pointer, slot and restart updates do not load the path to the IFU and the
  // memory side. The attribute stops synthesis from merging the two copies.
  (* dont_touch = "true" *)
  logic be_fire_copy;

  assign be_fire_copy  = rst_n && be_valid && in_slots(be_ptr, slot_live_q, commit_ptr_q);
  assign be_flush_fire = be_fire_copy;

  // Writeback of a sent entry that the back-end redirect does not kill. The writeback comes a
  // cycle after the check stage, when the back end may already redirect on an op that the
  // block released early, so one for the redirected entry itself is kept.
  logic wb_sent;

  assign wb_sent   = in_slots(wb_ptr, slot_sent, commit_ptr_q);
  assign wb_accept = rst_n && wb_valid && wb_sent && !(be_fire && younger(wb_ptr, be_ptr));

  // Drop an IFU redirect in any cycle with a back-end redirect, live or not,
  // so that the redirect rows can be read before the live check settles. It
  // then needs no wait for be_fire either.
  logic ifu_redirect_asked;

  assign ifu_redirect_asked = rst_n && wb_valid && wb_redirect && wb_sent && !be_valid;

  // Overrides, s3 ahead of s2
  logic s3_live;
  logic s2_live;
  logic s3_wins;
  logic s2_wins;

  assign s3_live = in_slots(s3_ptr, slot_live_q, commit_ptr_q);
  assign s2_live = in_slots(s2_ptr, slot_live_q, commit_ptr_q);
  assign s3_wins = s3_valid && s3_override && s3_live;
  assign s2_wins = s2_valid && s2_override && s2_live;

  // Settle the order of each override against the IFU redirect from the
  // pointers alone, because the override flags arrive late and only select
  // among these terms. An override of an entry older than wb_ptr kills the
  // redirect, and any other IFU redirect beats the override.
  logic s3_before_wb;
  logic s2_before_wb;
  logic s3_kills_wb;
  logic s3_spares_wb;
  logic s2_kills_wb;
  logic s3_beats_wb;
  logic s2_beats_wb;

  assign s3_before_wb = younger(wb_ptr, s3_ptr);
  assign s2_before_wb = younger(wb_ptr, s2_ptr);
  assign s3_kills_wb = s3_valid && s3_live && s3_before_wb;
  assign s3_spares_wb = s3_valid && s3_live && !s3_before_wb;
  assign s2_kills_wb = s2_valid && s2_live && s2_before_wb;
  assign s3_beats_wb = !ifu_redirect_asked || s3_before_wb;
  assign s2_beats_wb = !ifu_redirect_asked || s2_before_wb;

  assign ifu_redirect_fire = ifu_redirect_asked && !(s3_override && s3_kills_wb) &&
      !(s2_override && s2_kills_wb && !(s3_override && s3_spares_wb));
  assign redirect_fire = be_fire || ifu_redirect_fire;
  assign redirect_ptr = be_fire ? be_ptr : wb_ptr;

  assign s3_override_fire = rst_n && s3_wins && !be_fire && s3_beats_wb;
  assign s2_override_fire = rst_n && s2_wins && !s3_wins && !be_fire && s2_beats_wb;
  assign override_fire = s3_override_fire || s2_override_fire;
  assign override_ptr = s3_override_fire ? s3_ptr : s2_ptr;
  assign override_from_s3 = s3_wins;

  // An override kills the writeback of a younger entry. Its data then lands
  // in a dead slot, so only ifu_wb_ptr needs to know.
  logic wb_advance;

  assign wb_advance = wb_accept && !(s3_override_fire && younger(
      wb_ptr, s3_ptr
  )) && !(s2_override_fire && younger(
      wb_ptr, s2_ptr
  ));

  // Stage results. A result for an entry that the winning redirect or
  // override kills lands in a dead slot, which the next enqueue rewrites, so
  // only a dropped override needs to be stopped. The redirected entry itself
  // keeps the redirect's end, because the redirect write comes first.
  assign s3_data_write = rst_n && s3_valid;
  assign s2_data_write = rst_n && s2_valid;
  assign s3_pred_write = s3_data_write && !(s3_override && redirect_fire);
  assign s2_pred_write = s2_data_write && !(s2_override && redirect_fire);

  // Enqueue and commit
  assign enq_fire = rst_n && enq_valid && enq_ready && !redirect_fire && !override_fire;
  assign early_send_consume = enq_fire && early_sent_q;
  assign consume = head_consume && head_valid;

  // Candidate pointers
  ftq_ptr_t bpu_inc;
  ftq_ptr_t ifu_inc;
  ftq_ptr_t pf_inc;
  ftq_ptr_t commit_inc;
  ftq_ptr_t redirect_next;
  ftq_ptr_t s3_next;
  ftq_ptr_t s2_next;
  ftq_ptr_t wb_next;
  ftq_ptr_t commit_ptr_next;

  assign bpu_inc         = ptr_inc(bpu_ptr_q);
  assign ifu_inc         = ptr_inc(ifu_ptr_q);
  assign pf_inc          = ptr_inc(pf_ptr_q);
  assign commit_inc      = ptr_inc(commit_ptr_q);
  assign s3_next         = ptr_inc(s3_ptr);
  assign s2_next         = ptr_inc(s2_ptr);
  assign wb_next         = ptr_inc(wb_ptr);
  assign redirect_next   = be_valid ? ptr_inc(be_ptr) : wb_next;
  assign commit_ptr_next = consume ? commit_inc : commit_ptr_q;
  assign commit_next_idx = commit_ptr_next.idx;
  assign ifu_after_idx   = ifu_inc.idx;
  assign pf_after_idx    = pf_inc.idx;

  // Pull-back tests of each pointer against the entry after each override.
  // They matter only for a live override entry, so each is one compare of
  // two pointers with no detour through commit_ptr. The tests with and
  // without a request step are made side by side. pf_ptr takes the request
  // step too when it equals ifu_ptr, because it never falls behind ifu_ptr.
  logic ifu_step_past_s3;
  logic ifu_step_past_s2;
  logic ifu_hold_past_s3;
  logic ifu_hold_past_s2;
  logic pf_step_past_s3;
  logic pf_step_past_s2;
  logic pf_hold_past_s3;
  logic pf_hold_past_s2;
  logic ifu_wb_past_s3;
  logic ifu_wb_past_s2;
  logic wb_ahead;

  assign pf_step          = pf_fire || (req_fire && pf_ptr_q == ifu_ptr_q);
  assign ifu_step_past_s3 = beyond(ifu_ptr_q, s3_ptr);
  assign ifu_step_past_s2 = beyond(ifu_ptr_q, s2_ptr);
  assign ifu_hold_past_s3 = younger(ifu_ptr_q, s3_next);
  assign ifu_hold_past_s2 = younger(ifu_ptr_q, s2_next);
  assign pf_step_past_s3  = beyond(pf_ptr_q, s3_ptr);
  assign pf_step_past_s2  = beyond(pf_ptr_q, s2_ptr);
  assign pf_hold_past_s3  = younger(pf_ptr_q, s3_next);
  assign pf_hold_past_s2  = younger(pf_ptr_q, s2_next);
  assign ifu_wb_past_s3   = younger(ifu_wb_ptr_q, s3_next);
  assign ifu_wb_past_s2   = younger(ifu_wb_ptr_q, s2_next);
  assign wb_ahead         = !younger(ifu_wb_ptr_q, wb_ptr);

  // Next pointers
  ftq_ptr_t bpu_next;
  ftq_ptr_t ifu_next;
  ftq_ptr_t ifu_step_next;
  ftq_ptr_t ifu_hold_next;
  ftq_ptr_t pf_next;
  ftq_ptr_t pf_step_next;
  ftq_ptr_t pf_hold_next;
  ftq_ptr_t ifu_wb_next;

  always_comb begin
    if (redirect_fire) begin
      bpu_next = redirect_next;
    end else if (s3_override_fire) begin
      bpu_next = s3_next;
    end else if (s2_override_fire) begin
      bpu_next = s2_next;
    end else if (enq_fire) begin
      bpu_next = bpu_inc;
    end else begin
      bpu_next = bpu_ptr_q;
    end
  end

  // Advance ifu_ptr with bpu_ptr when s1 writes the early-sent entry. Both
  // outcomes of a fetch request are made first, because req_ready can
  // depend on this cycle's flush and arrives last.
  always_comb begin
    if (redirect_fire) begin
      ifu_step_next = redirect_next;
    end else if (early_send_consume) begin
      ifu_step_next = bpu_inc;
    end else if (s3_override_fire && ifu_step_past_s3) begin
      ifu_step_next = s3_next;
    end else if (s2_override_fire && ifu_step_past_s2) begin
      ifu_step_next = s2_next;
    end else begin
      ifu_step_next = ifu_inc;
    end
  end

  always_comb begin
    if (redirect_fire) begin
      ifu_hold_next = redirect_next;
    end else if (early_send_consume) begin
      ifu_hold_next = bpu_inc;
    end else if (s3_override_fire && ifu_hold_past_s3) begin
      ifu_hold_next = s3_next;
    end else if (s2_override_fire && ifu_hold_past_s2) begin
      ifu_hold_next = s2_next;
    end else begin
      ifu_hold_next = ifu_ptr_q;
    end
  end

  assign ifu_next = req_fire ? ifu_step_next : ifu_hold_next;

  always_comb begin
    if (redirect_fire) begin
      pf_step_next = redirect_next;
    end else if (early_send_consume) begin
      pf_step_next = bpu_inc;
    end else if (s3_override_fire && pf_step_past_s3) begin
      pf_step_next = s3_next;
    end else if (s2_override_fire && pf_step_past_s2) begin
      pf_step_next = s2_next;
    end else begin
      pf_step_next = pf_inc;
    end
  end

  always_comb begin
    if (redirect_fire) begin
      pf_hold_next = redirect_next;
    end else if (early_send_consume) begin
      pf_hold_next = bpu_inc;
    end else if (s3_override_fire && pf_hold_past_s3) begin
      pf_hold_next = s3_next;
    end else if (s2_override_fire && pf_hold_past_s2) begin
      pf_hold_next = s2_next;
    end else begin
      pf_hold_next = pf_ptr_q;
    end
  end

  assign pf_next = pf_step ? pf_step_next : pf_hold_next;

  // Move ifu_wb_ptr forward only, and never past ifu_ptr
  always_comb begin
    if (redirect_fire) begin
      ifu_wb_next = redirect_next;
    end else if (s3_override_fire && ifu_wb_past_s3) begin
      ifu_wb_next = s3_next;
    end else if (s2_override_fire && ifu_wb_past_s2) begin
      ifu_wb_next = s2_next;
    end else if (wb_advance && wb_ahead) begin
      ifu_wb_next = wb_next;
    end else begin
      ifu_wb_next = ifu_wb_ptr_q;
    end
  end

  // Request valids for the next cycle, made for a step and a hold of each
  // pointer so that the handshake picks last. A redirect, an early-sent
  // enqueue or an override that pulls a pointer back leaves it on bpu_next,
  // where nothing is pending. Each case is written out, because the override
  // fires come late and a compare against bpu_next after them misses timing.
  // The slot under a pointer may be rewritten by s1 in this cycle, and then
  // takes the sent flag that the enqueue writes.
  logic [IDX_W-1:0] ifu_after;
  logic             sent_step;
  logic             sent_hold;
  logic             req_step_valid;
  logic             req_hold_valid;
  logic             pf_step_valid;
  logic             pf_hold_valid;
  logic             req_valid_q;
  logic             pf_req_valid_q;

  assign ifu_after = ifu_inc.idx[IDX_W-1:0];
  assign sent_step = (enq_ready && bpu_idx == ifu_after) ? early_sent_q : sent_after_ifu;
  assign sent_hold = (enq_ready && bpu_idx == ifu_idx) ? early_sent_q : sent_at_ifu;

  // Pending after each outcome, before the sent flag
  logic ifu_step_pending;
  logic ifu_hold_pending;
  logic pf_step_pending;
  logic pf_hold_pending;

  always_comb begin
    if (s3_override_fire) begin
      ifu_step_pending = !ifu_step_past_s3 && ptr_pos(ifu_ptr_q) != ptr_pos(s3_ptr);
      ifu_hold_pending = !ifu_step_past_s3;
      pf_step_pending  = !pf_step_past_s3 && ptr_pos(pf_ptr_q) != ptr_pos(s3_ptr);
      pf_hold_pending  = !pf_step_past_s3;
    end else if (s2_override_fire) begin
      ifu_step_pending = !ifu_step_past_s2 && ptr_pos(ifu_ptr_q) != ptr_pos(s2_ptr);
      ifu_hold_pending = !ifu_step_past_s2;
      pf_step_pending  = !pf_step_past_s2 && ptr_pos(pf_ptr_q) != ptr_pos(s2_ptr);
      pf_hold_pending  = !pf_step_past_s2;
    end else if (enq_fire) begin
      ifu_step_pending = !early_sent_q && ptr_pos(ifu_ptr_q) != ptr_pos(bpu_ptr_q);
      ifu_hold_pending = !early_sent_q && ptr_pos(ifu_ptr_q) != ptr_pos(bpu_inc);
      pf_step_pending  = !early_sent_q && ptr_pos(pf_ptr_q) != ptr_pos(bpu_ptr_q);
      pf_hold_pending  = !early_sent_q && ptr_pos(pf_ptr_q) != ptr_pos(bpu_inc);
    end else begin
      ifu_step_pending = ptr_pos(ifu_inc) != ptr_pos(bpu_ptr_q);
      ifu_hold_pending = ptr_pos(ifu_ptr_q) != ptr_pos(bpu_ptr_q);
      pf_step_pending  = ptr_pos(pf_inc) != ptr_pos(bpu_ptr_q);
      pf_hold_pending  = ptr_pos(pf_ptr_q) != ptr_pos(bpu_ptr_q);
    end
  end

  assign req_step_valid = !redirect_fire && ifu_step_pending && !sent_step;
  assign req_hold_valid = !redirect_fire && ifu_hold_pending && !sent_hold;
  assign pf_step_valid  = !redirect_fire && pf_step_pending;
  assign pf_hold_valid  = !redirect_fire && pf_hold_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_valid_q    <= 1'b0;
      pf_req_valid_q <= 1'b0;
    end else begin
      req_valid_q    <= req_fire ? req_step_valid : req_hold_valid;
      pf_req_valid_q <= pf_step ? pf_step_valid : pf_hold_valid;
    end
  end

  // Keep both quiet in reset, before the first edge clears the flops
  assign req_valid    = rst_n && req_valid_q;
  assign pf_req_valid = rst_n && pf_req_valid_q;

  // Next live slots. A redirect or an override leaves the slots from
  // commit_ptr through its entry, and a consume clears the head slot.
  logic [ENTRIES-1:0] redirect_slots;
  logic [ENTRIES-1:0] override_slots;
  logic [ENTRIES-1:0] head_slot;

  assign redirect_slots = slots_through(
      be_valid ? be_ptr.idx[IDX_W-1:0] : wb_ptr.idx[IDX_W-1:0], commit_idx
  );
  assign override_slots = slots_through(
      s3_wins ? s3_ptr.idx[IDX_W-1:0] : s2_ptr.idx[IDX_W-1:0], commit_idx
  );
  assign head_slot = consume ? slot_of(commit_idx) : '0;

  always_comb begin
    if (redirect_fire) begin
      slot_live_next = redirect_slots;
    end else if (override_fire) begin
      slot_live_next = override_slots;
    end else if (enq_fire) begin
      slot_live_next = slot_live_q | slot_of(bpu_idx);
    end else begin
      slot_live_next = slot_live_q;
    end
    slot_live_next = slot_live_next & ~head_slot;
  end

  // Pointer registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bpu_ptr_q    <= '0;
      pf_ptr_q     <= '0;
      ifu_ptr_q    <= '0;
      ifu_wb_ptr_q <= '0;
      commit_ptr_q <= '0;
      early_sent_q <= 1'b0;
      slot_live_q  <= '0;
    end else begin
      bpu_ptr_q    <= bpu_next;
      pf_ptr_q     <= pf_next;
      ifu_ptr_q    <= ifu_next;
      ifu_wb_ptr_q <= ifu_wb_next;
      commit_ptr_q <= commit_ptr_next;
      slot_live_q  <= slot_live_next;

      if (redirect_fire) begin
        early_sent_q <= 1'b1;
      end else if (override_fire || enq_fire) begin
        early_sent_q <= 1'b0;
      end
    end
  end

endmodule
