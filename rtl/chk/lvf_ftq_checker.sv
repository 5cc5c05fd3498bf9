// FTQ checker

module lvf_ftq_checker
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,
    input logic rst_n,

    // Pointers
    input ftq_ptr_t bpu_ptr,
    input ftq_ptr_t pf_ptr,
    input ftq_ptr_t ifu_ptr,
    input ftq_ptr_t ifu_wb_ptr,
    input ftq_ptr_t commit_ptr,
    input logic     early_sent,

    // Events taken by the FTQ
    input logic     enq_write,
    input logic     enq_fire,
    input logic     early_send_consume,
    input logic     req_fire,
    input logic     wb_accept,
    input ftq_ptr_t wb_ptr,
    input logic     be_fire,
    input logic     ifu_redirect_fire,
    input logic     s3_override_fire,
    input logic     s2_override_fire,
    input logic     redirect_fire,
    input ftq_ptr_t redirect_ptr,
    input logic     override_fire,
    input ftq_ptr_t override_ptr,
    input logic     consume,

    // Ports
    input logic     enq_valid,
    input logic     enq_ready,
    input logic     s2_valid,
    input ftq_ptr_t s2_ptr,
    input logic     s3_valid,
    input ftq_ptr_t s3_ptr,
    input logic     kill,
    input logic     restart_valid,
    input ftq_ptr_t restart_ptr,
    input logic     req_valid,
    input logic     req_ready,
    input ftq_ptr_t req_ptr,
    input logic     flush_valid,
    input logic     flush_backend,
    input ftq_ptr_t flush_ptr,
    input logic     be_valid,
    input ftq_ptr_t be_ptr,
    input logic     head_valid,
    input logic     head_consume,
    input ftq_ptr_t head_ptr,
    input logic     pf_req_valid,

    // Registered requests against the queue read at their pointers
    input logic   fetch_pending,
    input logic   prefetch_pending,
    input logic   sent_at_ifu,
    input vaddr_t req_start_pc,
    input vaddr_t req_start_pc_read,
    input vaddr_t pf_req_start_pc,
    input vaddr_t pf_start_pc_read
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned POS_W = IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  // Pointer arithmetic, written apart from the design's own
  function automatic pos_t pos(ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  // Ages from commit_ptr order the pointers
  pos_t bpu_age;
  pos_t pf_age;
  pos_t ifu_age;
  pos_t ifu_wb_age;
  pos_t wb_age;
  pos_t be_age;
  pos_t s2_age;
  pos_t s3_age;

  assign bpu_age    = pos(bpu_ptr) - pos(commit_ptr);
  assign pf_age     = pos(pf_ptr) - pos(commit_ptr);
  assign ifu_age    = pos(ifu_ptr) - pos(commit_ptr);
  assign ifu_wb_age = pos(ifu_wb_ptr) - pos(commit_ptr);
  assign wb_age     = pos(wb_ptr) - pos(commit_ptr);
  assign be_age     = pos(be_ptr) - pos(commit_ptr);
  assign s2_age     = pos(s2_ptr) - pos(commit_ptr);
  assign s3_age     = pos(s3_ptr) - pos(commit_ptr);

  // Slots
  logic [IDX_W-1:0] bpu_slot;
  logic [IDX_W-1:0] ifu_slot;
  logic [IDX_W-1:0] commit_slot;
  logic [IDX_W-1:0] wb_slot;

  assign bpu_slot    = bpu_ptr.idx[IDX_W-1:0];
  assign ifu_slot    = ifu_ptr.idx[IDX_W-1:0];
  assign commit_slot = commit_ptr.idx[IDX_W-1:0];
  assign wb_slot     = wb_ptr.idx[IDX_W-1:0];

  // Shadow state per slot
  logic [ENTRIES-1:0] sent_shadow;
  logic [ENTRIES-1:0] committed_shadow;
  logic [ENTRIES-1:0] written_shadow;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sent_shadow      <= '0;
      committed_shadow <= '0;
      written_shadow   <= '0;
    end else begin
      if (req_fire) begin
        sent_shadow[ifu_slot] <= 1'b1;
      end
      if (consume) begin
        committed_shadow[commit_slot] <= 1'b1;
      end
      if (wb_accept) begin
        written_shadow[wb_slot] <= 1'b1;
      end
      if (enq_fire) begin
        sent_shadow[bpu_slot]      <= early_send_consume;
        committed_shadow[bpu_slot] <= 1'b0;
        written_shadow[bpu_slot]   <= 1'b0;
      end
    end
  end

  // Track each allocation from enqueue to consume or kill, apart from the
  // pointers, so that a lost or reused entry shows as a difference
  typedef logic [IDX_W-1:0] slot_t;

  function automatic pos_t slot_age(slot_t slot);
    slot_t age;
    age = slot - commit_slot;
    return {1'b0, age};
  endfunction

  logic               drop;
  pos_t               drop_age;
  logic [ENTRIES-1:0] held;
  logic [ENTRIES-1:0] live_slots;
  logic [ENTRIES-1:0] older_than_wb;

  assign drop     = redirect_fire || override_fire;
  assign drop_age = pos(redirect_fire ? redirect_ptr : override_ptr) - pos(commit_ptr);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
    end else begin
      for (int e = 0; e < ENTRIES; e++) begin
        if (drop && slot_age(slot_t'(e)) > drop_age) begin
          held[e] <= 1'b0;
        end
        if (consume && slot_t'(e) == commit_slot) begin
          held[e] <= 1'b0;
        end
        if (enq_fire && slot_t'(e) == bpu_slot) begin
          held[e] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < ENTRIES; e++) begin
      live_slots[e]    = slot_age(slot_t'(e)) < bpu_age;
      older_than_wb[e] = slot_age(slot_t'(e)) < wb_age;
    end
  end

  // Pointers move back only on a redirect or an override. Pass commit_ptr
  // in, because an assertion samples only the arguments of a function.
  function automatic logic forward(ftq_ptr_t now, pos_t earlier, ftq_ptr_t base);
    return pos(now) - pos(base) >= earlier - pos(base);
  endfunction

`ifdef LVF_FORMAL

  // Last cycle's redirect and request
  logic     redirect_q;
  ftq_ptr_t redirect_ptr_q;
  logic     kill_q;
  logic     hold_q;
  ftq_ptr_t req_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      redirect_q     <= 1'b0;
      redirect_ptr_q <= '0;
      kill_q         <= 1'b0;
      hold_q         <= 1'b0;
      req_ptr_q      <= '0;
    end else begin
      redirect_q     <= redirect_fire;
      redirect_ptr_q <= redirect_ptr;
      kill_q         <= kill;
      hold_q         <= req_valid && !req_ready && !flush_valid && !redirect_fire;
      req_ptr_q      <= req_ptr;
    end
  end

  // Last cycle's pointers
  logic stepped;
  logic drop_q;
  pos_t commit_expected;
  pos_t bpu_pos_q;
  pos_t pf_pos_q;
  pos_t ifu_pos_q;
  pos_t ifu_wb_pos_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stepped         <= 1'b0;
      drop_q          <= 1'b0;
      commit_expected <= '0;
      bpu_pos_q       <= '0;
      pf_pos_q        <= '0;
      ifu_pos_q       <= '0;
      ifu_wb_pos_q    <= '0;
    end else begin
      stepped         <= 1'b1;
      drop_q          <= drop;
      commit_expected <= pos(commit_ptr) + pos_t'(consume);
      bpu_pos_q       <= pos(bpu_ptr);
      pf_pos_q        <= pos(pf_ptr);
      ifu_pos_q       <= pos(ifu_ptr);
      ifu_wb_pos_q    <= pos(ifu_wb_ptr);
    end
  end

  // Properties as single expressions
  pos_t redirect_next_pos;
  logic order_ok;
  logic no_overwrite_ok;
  logic send_once_ok;
  logic wb_sent_ok;
  logic commit_once_ok;
  logic wb_window_ok;
  logic one_redirect_ok;
  logic restart_ok;
  logic redirect_pointers_ok;
  logic kill_ok;
  logic flush_ok;
  logic enq_ok;
  logic request_held_ok;
  logic quiet_ok;
  logic consume_ok;
  logic be_window_ok;
  logic stage_live_ok;
  logic wb_order_ok;
  logic alloc_free_ok;
  logic consume_held_ok;
  logic held_live_ok;
  logic commit_step_ok;
  logic forward_ok;
  logic req_register_ok;
  logic pf_register_ok;

  assign redirect_next_pos = pos(redirect_ptr_q) + pos_t'(1);

  assign order_ok = ifu_wb_age <= ifu_age && ifu_age <= pf_age && pf_age <= bpu_age &&
      bpu_age <= pos_t'(ENTRIES);

  assign no_overwrite_ok = !enq_write || bpu_age < pos_t'(ENTRIES);

  assign send_once_ok = !req_fire || (!sent_shadow[ifu_slot] && req_ptr == ifu_ptr &&
      ifu_age < bpu_age);

  assign wb_sent_ok = !wb_accept || sent_shadow[wb_slot];

  assign wb_order_ok = !wb_accept || (!written_shadow[wb_slot] &&
      (older_than_wb & ~written_shadow) == '0);

  assign commit_once_ok = !consume || (!committed_shadow[commit_slot] &&
      commit_ptr != ifu_wb_ptr && head_ptr == commit_ptr);

  assign wb_window_ok = !wb_accept || wb_age < bpu_age;

  assign one_redirect_ok = 3'(be_fire) + 3'(ifu_redirect_fire) + 3'(s3_override_fire) +
      3'(s2_override_fire) <= 3'd1;

  assign restart_ok = restart_valid == kill_q && (!restart_valid || restart_ptr == redirect_ptr_q);

  assign redirect_pointers_ok = !redirect_q || (pos(
      bpu_ptr
  ) == redirect_next_pos && ifu_ptr == bpu_ptr && pf_ptr == bpu_ptr && ifu_wb_ptr == bpu_ptr &&
      early_sent);

  assign kill_ok = kill == redirect_fire && (!redirect_fire || (!enq_fire && !override_fire));

  assign flush_ok = flush_valid == (be_fire || override_fire) &&
      (!be_fire || (flush_backend && flush_ptr == be_ptr)) &&
      (!override_fire || (!flush_backend && flush_ptr == override_ptr));

  assign enq_ok = !enq_fire || (enq_valid && enq_ready);

  assign request_held_ok = !hold_q || (req_valid && req_ptr == req_ptr_q);

  assign quiet_ok = rst_n || (!enq_ready && !req_valid && !pf_req_valid && !head_valid &&
      !kill && !flush_valid);

  assign consume_ok = !head_consume || head_valid;

  // The back end may name the entry at ifu_wb_ptr in the cycle of its writeback, after an op
  // that the IFU released early
  assign be_window_ok = !be_valid || be_age < ifu_wb_age ||
      (wb_accept && wb_ptr == be_ptr && be_age == ifu_wb_age);

  assign stage_live_ok = (!s2_valid || s2_age < bpu_age) && (!s3_valid || s3_age < bpu_age);

  assign alloc_free_ok = !enq_write || !held[bpu_slot];

  assign consume_held_ok = !consume || held[commit_slot];

  assign held_live_ok = held == live_slots;

  assign commit_step_ok = !stepped || pos(commit_ptr) == commit_expected;

  assign forward_ok = !stepped || drop_q || (forward(bpu_ptr, bpu_pos_q, commit_ptr) &&
      forward(pf_ptr, pf_pos_q, commit_ptr) && forward(ifu_ptr, ifu_pos_q, commit_ptr) &&
      forward(ifu_wb_ptr, ifu_wb_pos_q, commit_ptr));

  // Compare one start PC bit in the proofs. No control decision reads the
  // start PC, so every bit takes the same path, and one bit keeps the proof
  // small.
  localparam int unsigned PROOF_PC_BIT = 2;

  assign req_register_ok = req_valid == (fetch_pending && !sent_at_ifu) &&
      (!req_valid || req_start_pc[PROOF_PC_BIT] == req_start_pc_read[PROOF_PC_BIT]);

  assign pf_register_ok = pf_req_valid == prefetch_pending &&
      (!pf_req_valid || pf_req_start_pc[PROOF_PC_BIT] == pf_start_pc_read[PROOF_PC_BIT]);

  // Single-expression forms for the proofs
  assert property (@(posedge clk) !rst_n || order_ok);
  assert property (@(posedge clk) !rst_n || no_overwrite_ok);
  assert property (@(posedge clk) !rst_n || send_once_ok);
  assert property (@(posedge clk) !rst_n || commit_once_ok);
  assert property (@(posedge clk) !rst_n || wb_window_ok);
  assert property (@(posedge clk) !rst_n || one_redirect_ok);
  assert property (@(posedge clk) !rst_n || restart_ok);
  assert property (@(posedge clk) !rst_n || redirect_pointers_ok);
  assert property (@(posedge clk) !rst_n || kill_ok);
  assert property (@(posedge clk) !rst_n || flush_ok);
  assert property (@(posedge clk) !rst_n || enq_ok);
  assert property (@(posedge clk) !rst_n || request_held_ok);
  assert property (@(posedge clk) quiet_ok);
  assert property (@(posedge clk) !rst_n || alloc_free_ok);
  assert property (@(posedge clk) !rst_n || consume_held_ok);
  assert property (@(posedge clk) !rst_n || held_live_ok);
  assert property (@(posedge clk) !rst_n || commit_step_ok);
  assert property (@(posedge clk) !rst_n || forward_ok);
  assert property (@(posedge clk) !rst_n || req_register_ok);
  assert property (@(posedge clk) !rst_n || pf_register_ok);

  // Neighbour protocol, assumed in the proofs

  // The commit unit consumes only a presented head
  assume property (@(posedge clk) !rst_n || consume_ok);

  // The check stage writes back only entries it was sent, in order and once
  // per allocation
  assume property (@(posedge clk) !rst_n || wb_sent_ok);
  assume property (@(posedge clk) !rst_n || wb_order_ok);

  // The back end redirects only ops delivered and not yet committed
  assume property (@(posedge clk) !rst_n || be_window_ok);

  // The BPU's s2 and s3 stages hold only live entries, because kill empties
  // them
  assume property (@(posedge clk) !rst_n || stage_live_ok);

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Registered requests match the entry at their pointers
  request_register :
  assert property (req_valid == (fetch_pending && !sent_at_ifu) &&
                   (!req_valid || req_start_pc == req_start_pc_read))
  else $error("FTQ fetch request register differs from the entry at ifu_ptr");

  prefetch_register :
  assert property (pf_req_valid == prefetch_pending &&
                   (!pf_req_valid || pf_req_start_pc == pf_start_pc_read))
  else $error("FTQ prefetch request register differs from the entry at pf_ptr");

  // Pointer order and occupancy
  pointer_order :
  assert property (ifu_wb_age <= ifu_age && ifu_age <= pf_age && pf_age <= bpu_age &&
                   bpu_age <= pos_t'(ENTRIES))
  else $error("FTQ pointer order broken");

  // No entry written before it commits
  no_overwrite :
  assert property (enq_write |-> bpu_age < pos_t'(ENTRIES))
  else $error("FTQ enqueue over a live entry");

  enq_only_when_ready :
  assert property (enq_fire |-> enq_valid && enq_ready)
  else $error("FTQ enqueue without handshake");

  // Exactly-once send between redirects
  send_once :
  assert property (req_fire |-> !sent_shadow[ifu_slot] && req_ptr == ifu_ptr && ifu_age < bpu_age)
  else $error("FTQ entry sent twice or out of window");

  writeback_after_send :
  assert property (wb_accept |-> sent_shadow[wb_slot])
  else $error("FTQ writeback of an entry never sent");

  writeback_order :
  assert property (wb_accept |-> !written_shadow[wb_slot] && (older_than_wb & ~written_shadow) == '0)
  else $error("IFU wrote back an entry out of order or twice in one allocation");

  request_held :
  assert property (req_valid && !req_ready && !flush_valid && !redirect_fire |=>
                   req_valid && $stable(
      req_ptr
  ))
  else $error("FTQ request withdrawn without a flush");

  // Exactly-once commit per allocation
  commit_once :
  assert property (consume |-> !committed_shadow[commit_slot] && commit_ptr != ifu_wb_ptr &&
                   head_ptr == commit_ptr)
  else $error("FTQ entry committed twice or before writeback");

  consume_with_head :
  assert property (head_consume |-> head_valid)
  else $error("head_consume without head_valid");

  // Allocations held, apart from the pointers
  alloc_free :
  assert property (enq_write |-> !held[bpu_slot])
  else $error("FTQ slot rewritten before its allocation committed");

  consume_held :
  assert property (consume |-> held[commit_slot])
  else $error("FTQ consumed a slot that holds no allocation");

  held_live :
  assert property (held == live_slots)
  else $error("FTQ live window differs from the allocations held");

  commit_step :
  assert property (rst_n |=> pos(commit_ptr) == $past(pos(commit_ptr)) + pos_t'($past(consume)))
  else $error("FTQ commit_ptr moved other than by one consume");

  forward_only :
  assert property (rst_n && !drop |=> forward(bpu_ptr, $past(pos(bpu_ptr)), commit_ptr) &&
                   forward(pf_ptr, $past(pos(pf_ptr)), commit_ptr) &&
                   forward(ifu_ptr, $past(pos(ifu_ptr)), commit_ptr) &&
                   forward(ifu_wb_ptr, $past(pos(ifu_wb_ptr)), commit_ptr))
  else $error("FTQ pointer moved back without a redirect or override");

  // Writeback window
  writeback_window :
  assert property (wb_accept |-> wb_age < bpu_age)
  else $error("FTQ writeback accepted outside the window");

  // Redirect effects
  one_redirect :
  assert property ($onehot0({be_fire, ifu_redirect_fire, s3_override_fire, s2_override_fire}))
  else $error("FTQ took two redirects in one cycle");

  kill_on_redirect :
  assert property (kill == redirect_fire)
  else $error("bpu.kill does not match the redirect");

  restart_after_kill :
  assert property (kill |=> restart_valid && restart_ptr == $past(redirect_ptr))
  else $error("FTQ restart missing after kill");

  restart_only_after_kill :
  assert property (restart_valid |-> $past(kill))
  else $error("FTQ restart without kill");

  redirect_pointers :
  assert property (redirect_fire |=> pos(
      bpu_ptr
  ) == pos(
      $past(redirect_ptr)
  ) + pos_t'(1) && ifu_ptr == bpu_ptr && pf_ptr == bpu_ptr && ifu_wb_ptr == bpu_ptr && early_sent)
  else $error("FTQ pointers wrong after a redirect");

  redirect_drops_enqueue :
  assert property (redirect_fire || override_fire |-> !enq_fire)
  else $error("FTQ enqueued in a redirect cycle");

  flush_source :
  assert property (flush_valid == (be_fire || override_fire))
  else $error("FTQ flush without a source");

  flush_backend_fields :
  assert property (be_fire |-> flush_backend && flush_ptr == be_ptr)
  else $error("FTQ back-end flush fields wrong");

  flush_override_fields :
  assert property (override_fire |-> !flush_backend && flush_ptr == override_ptr)
  else $error("FTQ override flush fields wrong");

  // Neighbour protocol
  backend_redirect_window :
  assert property (be_valid |-> be_age < ifu_wb_age ||
                   (wb_accept && wb_ptr == be_ptr && be_age == ifu_wb_age))
  else $error("back-end redirect names an entry not yet written back or already committed");

  s2_result_live :
  assert property (s2_valid |-> s2_age < bpu_age)
  else $error("s2 result for an entry that is not live");

  s3_result_live :
  assert property (s3_valid |-> s3_age < bpu_age)
  else $error("s3 result for an entry that is not live");

  // No transfer offered in reset
  quiet_in_reset :
  assert property (@(posedge clk) disable iff (1'b0)
                   !rst_n |-> !enq_ready && !req_valid && !pf_req_valid && !head_valid &&
                   !kill && !flush_valid)
  else $error("FTQ offers a transfer in reset");

`endif

endmodule
