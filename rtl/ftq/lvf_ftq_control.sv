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

    // Events taken this cycle
    output logic     enq_fire,
    output logic     early_send_consume,
    output logic     be_fire,
    output logic     ifu_redirect_fire,
    output logic     redirect_fire,
    output ftq_ptr_t redirect_ptr,
    output logic     s3_override_fire,
    output logic     s2_override_fire,
    output logic     override_fire,
    output ftq_ptr_t override_ptr,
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

  // Order every pointer by its age, its distance from commit_ptr. Each age is
  // one subtraction from a flop or an input, so that the compares below run
  // side by side and only the final selects wait for the events.
  pos_t commit_pos;
  pos_t bpu_age;
  pos_t pf_age;
  pos_t ifu_age;
  pos_t ifu_wb_age;
  pos_t s2_age;
  pos_t s3_age;
  pos_t s2_next_age;
  pos_t s3_next_age;

  assign commit_pos = ptr_pos(commit_ptr_q);
  assign bpu_age = ptr_pos(bpu_ptr_q) - commit_pos;
  assign pf_age = ptr_pos(pf_ptr_q) - commit_pos;
  assign ifu_age = ptr_pos(ifu_ptr_q) - commit_pos;
  assign ifu_wb_age = ptr_pos(ifu_wb_ptr_q) - commit_pos;
  assign s2_age = ptr_pos(s2_ptr) - commit_pos;
  assign s3_age = ptr_pos(s3_ptr) - commit_pos;
  assign s2_next_age = s2_age + pos_t'(1);
  assign s3_next_age = s3_age + pos_t'(1);

  // Decode which slots hold a live entry and which a sent one, from flops.
  // A pointer from a port is then checked by one lookup and a wrap compare
  // instead of a subtraction, which keeps those checks short.
  logic [  IDX_W-1:0] commit_idx;
  logic [ENTRIES-1:0] slot_live;
  logic [ENTRIES-1:0] slot_sent;
  logic               live_wraps;
  logic               sent_wraps;
  logic               queue_full;

  assign commit_idx = commit_ptr_q.idx[IDX_W-1:0];
  assign queue_full = bpu_age == pos_t'(ENTRIES);
  assign live_wraps = bpu_ptr_q.idx[IDX_W-1:0] < commit_idx;
  assign sent_wraps = ifu_ptr_q.idx[IDX_W-1:0] < commit_idx;

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      logic from_commit;
      logic below_bpu;
      logic below_ifu;
      from_commit = IDX_W'(e) >= commit_idx;
      below_bpu = IDX_W'(e) < bpu_ptr_q.idx[IDX_W-1:0];
      below_ifu = IDX_W'(e) < ifu_ptr_q.idx[IDX_W-1:0];
      slot_live[e] = queue_full || (live_wraps ? (from_commit || below_bpu) :
          (from_commit && below_bpu));
      slot_sent[e] = (ifu_age == pos_t'(ENTRIES)) || (sent_wraps ? (from_commit || below_ifu) :
          (from_commit && below_ifu));
    end
  end

  // The entry at a slot carries commit_ptr's wrap flag from commit_ptr on
  function automatic logic wrap_matches(ftq_ptr_t ptr, ftq_ptr_t base);
    logic from_base;
    from_base = ptr.idx[IDX_W-1:0] >= base.idx[IDX_W-1:0];
    return ptr.wrap == (from_base ? base.wrap : !base.wrap);
  endfunction

  function automatic logic in_slots(ftq_ptr_t ptr, logic [ENTRIES-1:0] slots, ftq_ptr_t base);
    return slots[ptr.idx[IDX_W-1:0]] && wrap_matches(ptr, base);
  endfunction

  // Order two pointers that both lie within one queue length
  function automatic logic younger(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx[IDX_W-1:0] > b.idx[IDX_W-1:0]) :
        (a.idx[IDX_W-1:0] < b.idx[IDX_W-1:0]);
  endfunction

  // Occupancy and the reserve entry
  assign enq_ready = rst_n && (bpu_age < pos_t'(ENTRIES - 1) ||
      (early_sent_q && bpu_age < pos_t'(ENTRIES)));

  assign fetch_pending = rst_n && (ifu_ptr_q != bpu_ptr_q);
  assign prefetch_pending = rst_n && (pf_ptr_q != bpu_ptr_q);
  assign chk_written = rst_n && in_slots(chk_ptr, slot_live, commit_ptr_q);
  assign head_valid = rst_n && (commit_ptr_q != ifu_wb_ptr_q) && head_ready;

  // Back-end redirect, for a live entry
  assign be_fire = rst_n && be_valid && in_slots(be_ptr, slot_live, commit_ptr_q);

  // Writeback of a sent entry that the back-end redirect does not kill
  assign wb_accept = rst_n && wb_valid && in_slots(
      wb_ptr, slot_sent, commit_ptr_q
  ) && !(be_fire && !younger(
      be_ptr, wb_ptr
  ));

  // Drop an IFU redirect in any cycle with a back-end redirect, live or not,
  // so that the redirect rows can be read before the live check settles.
  assign ifu_redirect_fire = wb_accept && wb_redirect && !be_valid;
  assign redirect_fire = be_fire || ifu_redirect_fire;
  assign redirect_ptr = be_fire ? be_ptr : wb_ptr;

  // Overrides, s3 ahead of s2
  logic s3_live;
  logic s2_live;

  assign s3_live = in_slots(s3_ptr, slot_live, commit_ptr_q);
  assign s2_live = in_slots(s2_ptr, slot_live, commit_ptr_q);

  assign s3_override_fire = rst_n && s3_valid && s3_override && s3_live && !redirect_fire;
  assign s2_override_fire = rst_n && s2_valid && s2_override && s2_live && !redirect_fire &&
      !s3_override_fire;
  assign override_fire = s3_override_fire || s2_override_fire;
  assign override_ptr = s3_override_fire ? s3_ptr : s2_ptr;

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
  assign redirect_next   = be_fire ? ptr_inc(be_ptr) : wb_next;
  assign commit_ptr_next = consume ? commit_inc : commit_ptr_q;
  assign commit_next_idx = commit_ptr_next.idx;

  // Pull-back tests of each pointer against the entry after each override.
  // pf_ptr takes the request step too when it equals ifu_ptr, because it
  // never falls behind ifu_ptr.
  logic pf_step;
  logic ifu_past_s3;
  logic ifu_past_s2;
  logic pf_past_s3;
  logic pf_past_s2;
  logic ifu_wb_past_s3;
  logic ifu_wb_past_s2;
  logic wb_ahead;

  assign pf_step        = pf_fire || (req_fire && pf_ptr_q == ifu_ptr_q);
  assign ifu_past_s3    = req_fire ? ifu_age > s3_age : ifu_age > s3_next_age;
  assign ifu_past_s2    = req_fire ? ifu_age > s2_age : ifu_age > s2_next_age;
  assign pf_past_s3     = pf_step ? pf_age > s3_age : pf_age > s3_next_age;
  assign pf_past_s2     = pf_step ? pf_age > s2_age : pf_age > s2_next_age;
  assign ifu_wb_past_s3 = ifu_wb_age > s3_next_age;
  assign ifu_wb_past_s2 = ifu_wb_age > s2_next_age;
  assign wb_ahead       = !younger(ifu_wb_ptr_q, wb_ptr);

  // Next pointers
  ftq_ptr_t bpu_next;
  ftq_ptr_t ifu_next;
  ftq_ptr_t pf_next;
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

  // Advance ifu_ptr with bpu_ptr when s1 writes the early-sent entry
  always_comb begin
    if (redirect_fire) begin
      ifu_next = redirect_next;
    end else if (early_send_consume) begin
      ifu_next = bpu_inc;
    end else if (s3_override_fire && ifu_past_s3) begin
      ifu_next = s3_next;
    end else if (s2_override_fire && ifu_past_s2) begin
      ifu_next = s2_next;
    end else if (req_fire) begin
      ifu_next = ifu_inc;
    end else begin
      ifu_next = ifu_ptr_q;
    end
  end

  always_comb begin
    if (redirect_fire) begin
      pf_next = redirect_next;
    end else if (early_send_consume) begin
      pf_next = bpu_inc;
    end else if (s3_override_fire && pf_past_s3) begin
      pf_next = s3_next;
    end else if (s2_override_fire && pf_past_s2) begin
      pf_next = s2_next;
    end else if (pf_step) begin
      pf_next = pf_inc;
    end else begin
      pf_next = pf_ptr_q;
    end
  end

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

  // Pointer registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bpu_ptr_q    <= '0;
      pf_ptr_q     <= '0;
      ifu_ptr_q    <= '0;
      ifu_wb_ptr_q <= '0;
      commit_ptr_q <= '0;
      early_sent_q <= 1'b0;
    end else begin
      bpu_ptr_q    <= bpu_next;
      pf_ptr_q     <= pf_next;
      ifu_ptr_q    <= ifu_next;
      ifu_wb_ptr_q <= ifu_wb_next;
      commit_ptr_q <= commit_ptr_next;

      if (redirect_fire) begin
        early_sent_q <= 1'b1;
      end else if (override_fire || enq_fire) begin
        early_sent_q <= 1'b0;
      end
    end
  end

endmodule
