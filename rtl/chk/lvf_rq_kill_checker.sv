// Request queue kill checker

module lvf_rq_kill_checker
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        push,
    input ftq_ptr_t                    push_ptr,
    input logic                        push_lookup,
    input rq_idx_t                     push_idx,
    input logic                        space,
    input rq_idx_t                     head,
    input logic                        replay_valid,
    input rq_idx_t                     replay_idx,
    input logic                        replay_take,
    input rq_idx_t                     f2_idx,
    input logic                        f2_answer,
    input logic                        f2_wait,
    input line_wait_t [     LINES-1:0] f2_line_wait,
    input logic                        f2_retry,
    input logic                        f2_park,
    input logic                        f2_walk_wait,
    input logic                        walk_issue,
    input logic                        owner_valid,
    input rq_idx_t                     owner_idx,
    input logic                        kill_valid,
    input logic                        kill_all,
    input ftq_ptr_t                    kill_ptr,
    input logic                        uop_enable,
    input logic                        uop_valid,
    input ftq_ptr_t                    uop_ptr,
    input logic                        uop_hit,
    input logic                        uop_miss_valid,
    input ftq_ptr_t                    uop_miss_ptr,
    input logic       [  RQ_DEPTH-1:0] valid,
    input logic       [  RQ_DEPTH-1:0] waiting,
    input logic       [  RQ_DEPTH-1:0] pending,
    input logic       [  RQ_DEPTH-1:0] parked,
    input logic       [  RQ_DEPTH-1:0] served,
    input logic       [  RQ_DEPTH-1:0] dead,
    input logic       [  RQ_DEPTH-1:0] walk_wait,
    input logic       [RQ_COUNT_W-1:0] count,
    input ftq_ptr_t   [  RQ_DEPTH-1:0] ptr
);

  typedef logic [RQ_DEPTH-1:0] rq_mask_t;

  function automatic logic hit(ftq_ptr_t request, logic all, logic ptr_kill, ftq_ptr_t at);
    return all || (ptr_kill && ftq_younger(request, at));
  endfunction

  // Slots from first, count of them, going round the end
  function automatic rq_mask_t run(rq_idx_t first, logic [RQ_IDX_W:0] length);
    rq_mask_t mask;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      mask[rq_idx_t'(first+rq_idx_t'(k))] = (RQ_IDX_W + 1)'(k) < length;
    end
    return mask;
  endfunction

  // Requests held: pushed and neither answered, dropped nor killed
  rq_mask_t                held;
  ftq_ptr_t [RQ_DEPTH-1:0] held_ptr;
  rq_idx_t                 oldest;
  logic     [  RQ_IDX_W:0] held_count;
  logic     [  RQ_IDX_W:0] dead_count;
  rq_mask_t                killed;
  logic                    push_killed;

  always_comb begin
    held_count = '0;
    dead_count = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      held_count = held_count + (RQ_IDX_W + 1)'(held[i]);
      dead_count = dead_count + (RQ_IDX_W + 1)'(dead[i]);
      killed[i]  = held[i] && hit(held_ptr[i], kill_all, kill_valid, kill_ptr);
    end
  end

  assign push_killed = hit(push_ptr, kill_all, kill_valid, kill_ptr);

  // Micro-op verdict of each held request: undecided from a marked push until
  // the first report or a disabled cycle, served by a hit report, and waiting
  // and parked as F2 left it
  rq_mask_t undecided;
  rq_mask_t served_record;
  rq_mask_t waiting_record;
  rq_mask_t parked_record;
  rq_mask_t reported;
  rq_mask_t hit_reported;
  logic     push_reported;
  logic     push_hit_reported;
  logic     drop;

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      reported[i] = (uop_valid && uop_ptr == held_ptr[i]) ||
          (uop_miss_valid && uop_miss_ptr == held_ptr[i]);
      hit_reported[i] = uop_valid && uop_hit && uop_ptr == held_ptr[i];
    end
  end

  assign push_reported = (uop_valid && uop_ptr == push_ptr) ||
      (uop_miss_valid && uop_miss_ptr == push_ptr);
  assign push_hit_reported = uop_valid && uop_hit && uop_ptr == push_ptr;

  // Drop a served request that waits at the head
  assign drop = held[oldest] && waiting_record[oldest] && served_record[oldest];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held   <= '0;
      oldest <= '0;
    end else begin
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (push && push_idx == rq_idx_t'(i)) begin
          held[i] <= !push_killed;
        end else if (killed[i] || (f2_answer && f2_idx == rq_idx_t'(i)) ||
                     (drop && oldest == rq_idx_t'(i))) begin
          held[i] <= 1'b0;
        end
      end
      oldest <= oldest + rq_idx_t'(f2_answer) + rq_idx_t'(drop);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (push && push_idx == rq_idx_t'(i)) begin
        held_ptr[i] <= push_ptr;
      end
    end
  end

  // Record the verdict, wait and park of each request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      undecided      <= '0;
      served_record  <= '0;
      waiting_record <= '0;
      parked_record  <= '0;
    end else begin
      for (int i = 0; i < RQ_DEPTH; i++) begin
        if (push && push_idx == rq_idx_t'(i)) begin
          undecided[i]      <= push_lookup && uop_enable && !push_reported;
          served_record[i]  <= push_hit_reported;
          waiting_record[i] <= 1'b0;
          parked_record[i]  <= 1'b0;
        end else begin
          if (reported[i]) begin
            undecided[i]     <= 1'b0;
            served_record[i] <= hit_reported[i];
          end else if (!uop_enable) begin
            undecided[i] <= 1'b0;
          end
          if (replay_take && replay_idx == rq_idx_t'(i)) begin
            waiting_record[i] <= 1'b0;
          end else if (f2_wait && f2_idx == rq_idx_t'(i)) begin
            waiting_record[i] <= 1'b1;
          end
          if (f2_wait && f2_idx == rq_idx_t'(i)) begin
            parked_record[i] <= f2_park;
          end
        end
      end
    end
  end

  // Slots killed last cycle, which must be gone now
  rq_mask_t dead_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dead_q <= '0;
    end else begin
      for (int i = 0; i < RQ_DEPTH; i++) begin
        dead_q[i] <= dead[i] && !(push && push_idx == rq_idx_t'(i));
      end
    end
  end

  logic live_ok;
  logic verdict_ok;
  logic served_replay_ok;
  logic parked_replay_ok;
  logic drop_ok;
  logic removed_ok;
  logic order_ok;
  logic push_ok;
  logic replay_ok;
  logic count_ok;
  logic ptr_ok;
  logic sorted_ok;

  // The count covers the dead requests until they are removed, and each held
  // request keeps its pointer. The held pointers run in FTQ order from the
  // oldest, within one FTQ length.
  assign count_ok = count == RQ_COUNT_W'(held_count) + RQ_COUNT_W'(dead_count);

  always_comb begin
    ptr_ok    = 1'b1;
    sorted_ok = 1'b1;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      if (held[i] && ptr[i] != held_ptr[i]) begin
        ptr_ok = 1'b0;
      end
    end
    for (int k = 1; k < RQ_DEPTH; k++) begin
      rq_idx_t slot;
      slot = oldest + rq_idx_t'(k);
      if ((RQ_IDX_W + 1)'(k) < held_count && (!ftq_younger(
              held_ptr[slot], held_ptr[slot-1'b1]
          ) || !ftq_younger(
              held_ptr[slot], held_ptr[oldest]
          ))) begin
        sorted_ok = 1'b0;
      end
    end
  end

  assign live_ok = (valid & ~dead) == held;

  // The queue's flags of each held request follow the record, a served or an
  // undecided parked request is never offered for replay, and a served head
  // that waits is gone in the next cycle
  logic    dropped_q;
  rq_idx_t dropped_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dropped_q <= 1'b0;
    end else begin
      dropped_q <= drop;
    end
    dropped_slot_q <= oldest;
  end

  assign verdict_ok = ((pending ^ undecided) & held) == '0 && ((served ^ served_record) & held) == '0 &&
      ((waiting ^ waiting_record) & held) == '0 && ((parked ^ parked_record) & held) == '0;
  assign served_replay_ok = !replay_valid || !served_record[replay_idx];
  assign parked_replay_ok = !replay_valid || !(parked_record[replay_idx] && undecided[replay_idx]);
  assign drop_ok = !dropped_q || head == dropped_slot_q + 1'b1;
  assign removed_ok = (dead_q & valid) == '0;
  assign order_ok = head == oldest && held == run(
      oldest, held_count
  ) && dead == run(
      oldest + rq_idx_t'(held_count), dead_count
  );
  assign push_ok = !push || (held_count < (RQ_IDX_W + 1)'(RQ_DEPTH) &&
      push_idx == oldest + rq_idx_t'(held_count));
  assign replay_ok = !replay_valid || (held[replay_idx] && !killed[replay_idx]);

  // The owner of the demand walk is in the queue, and unless killed it waits
  // for the walk with its verdict taken, so a served request never owns the
  // walk. A served head is dropped with the owner left in place, which would
  // hand a walk fault to the next request pushed into its slot.
  logic owner_live;
  logic owner_wait_ok;
  logic owner_served_ok;

  assign owner_live = owner_valid && valid[owner_idx] && !dead[owner_idx];
  assign owner_wait_ok = !owner_valid || (valid[owner_idx] && (dead[owner_idx] ||
      (waiting[owner_idx] && walk_wait[owner_idx] && !pending[owner_idx])));
  assign owner_served_ok = !owner_live || !served[owner_idx];

  // Neighbour protocol: F2 answers only the oldest held request and parks
  // only held ones, never one that waits in the queue, and starts no miss or
  // walk for a parked or served one. A walk starts only for a request that F2
  // sends to wait for it, once its micro-op lookup has missed or was never
  // made. The micro-op cache reports a hit only for an undecided request. A
  // push follows an accept with space, requests come in FTQ order, a pointer
  // kill lies within one FTQ length of the requests, and only an offered
  // replay is taken.
  localparam int unsigned POS_W = FTQ_IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  logic     space_q;
  ftq_ptr_t first_ptr;
  ftq_ptr_t last_ptr;
  pos_t     kill_ahead;
  pos_t     kill_behind;
  logic     kill_window_ok;
  rq_mask_t younger_than_held;
  logic     answer_ok;
  logic     wait_ok;
  logic     act_ok;
  logic     walk_start_ok;
  logic     hit_once_ok;
  logic     accept_ok;
  logic     push_order_ok;
  logic     take_ok;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      space_q <= 1'b0;
    end else begin
      space_q <= space;
    end
  end

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      younger_than_held[i] = !held[i] || ftq_younger(push_ptr, held_ptr[i]);
    end
  end

  assign first_ptr = held_count != '0 ? held_ptr[oldest] : push_ptr;
  assign last_ptr = push ? push_ptr : held_ptr[oldest+rq_idx_t'(held_count-1'b1)];
  assign kill_ahead = pos_t'(kill_ptr) - pos_t'(first_ptr);
  assign kill_behind = pos_t'(last_ptr) - pos_t'(kill_ptr);
  assign kill_window_ok = !kill_valid || kill_all || (held_count == '0 && !push) ||
      kill_ahead < pos_t'(FTQ_ENTRIES) || kill_behind < pos_t'(FTQ_ENTRIES);

  logic f2_starts;

  assign answer_ok = !f2_answer || (held[f2_idx] && f2_idx == oldest && !waiting_record[f2_idx]);
  assign wait_ok = !f2_wait || (held[f2_idx] && !f2_answer && !waiting_record[f2_idx]);
  assign f2_starts = walk_issue ||
      (f2_wait && (f2_line_wait[0].valid || f2_line_wait[1].valid || f2_retry));
  assign act_ok = !f2_starts || !(f2_park || (held[f2_idx] && served_record[f2_idx]));
  assign walk_start_ok = !walk_issue || (f2_wait && f2_walk_wait && !f2_park &&
      !served_record[f2_idx] && !hit_reported[f2_idx] &&
      (!undecided[f2_idx] || reported[f2_idx]));
  assign hit_once_ok = (hit_reported & held & ~undecided) == '0;
  assign accept_ok = !push || space_q;
  assign push_order_ok = !push || younger_than_held == '1;
  assign take_ok = !replay_take || replay_valid;

`ifdef LVF_FORMAL

  assert property (@(posedge clk) !rst_n || live_ok);
  assert property (@(posedge clk) !rst_n || removed_ok);
  assert property (@(posedge clk) !rst_n || order_ok);
  assert property (@(posedge clk) !rst_n || push_ok);
  assert property (@(posedge clk) !rst_n || replay_ok);
  assert property (@(posedge clk) !rst_n || count_ok);
  assert property (@(posedge clk) !rst_n || ptr_ok);
  assert property (@(posedge clk) !rst_n || sorted_ok);
  assert property (@(posedge clk) !rst_n || verdict_ok);
  assert property (@(posedge clk) !rst_n || served_replay_ok);
  assert property (@(posedge clk) !rst_n || parked_replay_ok);
  assert property (@(posedge clk) !rst_n || drop_ok);
  assert property (@(posedge clk) !rst_n || owner_wait_ok);
  assert property (@(posedge clk) !rst_n || owner_served_ok);

  assume property (@(posedge clk) !rst_n || answer_ok);
  assume property (@(posedge clk) !rst_n || wait_ok);
  assume property (@(posedge clk) !rst_n || accept_ok);
  assume property (@(posedge clk) !rst_n || push_order_ok);
  assume property (@(posedge clk) !rst_n || take_ok);
  assume property (@(posedge clk) !rst_n || kill_window_ok);
  assume property (@(posedge clk) !rst_n || walk_start_ok);
  assume property (@(posedge clk) !rst_n || hit_once_ok);

`ifdef LVF_FORMAL_COVER

  logic removed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      removed_q <= 1'b0;
    end else begin
      removed_q <= kill_valid && killed != '0;
    end
  end

  // A pointer kill of part of a full queue, a push killed and a push kept in
  // a kill cycle, a push over a dead slot, a replay after a kill, a served
  // head dropped behind other requests, a decided parked request replayed
  // ahead of the head, and a served head dropped while another request owns
  // the walk
  reach_partial_kill_full :
  cover property (@(posedge clk) rst_n && kill_valid && !kill_all && held == '1 &&
                  killed != '0 && killed != held);
  reach_push_killed :
  cover property (@(posedge clk) rst_n && push && kill_valid && !kill_all && push_killed);
  reach_push_kept :
  cover property (@(posedge clk) rst_n && push && kill_valid && !kill_all && !push_killed &&
                  held != '0);
  reach_push_over_dead :
  cover property (@(posedge clk) rst_n && push && dead[push_idx]);
  reach_replay_after_kill :
  cover property (@(posedge clk) rst_n && removed_q && replay_valid && held != '0);
  reach_served_drop :
  cover property (@(posedge clk) rst_n && drop && push && held_count > (RQ_IDX_W + 1)'(1));
  reach_parked_replay_ahead :
  cover property (@(posedge clk) rst_n && replay_valid && parked_record[replay_idx] &&
                  replay_idx != oldest);
  reach_drop_beside_walk :
  cover property (@(posedge clk) rst_n && drop && owner_live);

`endif

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Kills take effect in the next cycle and remove the request after it
  live_matches_held :
  assert property (live_ok)
  else $error("request queue live set differs from the requests not answered or killed");

  dead_removed :
  assert property (removed_ok)
  else $error("killed request still in the request queue two cycles after its kill");

  // Live requests from the head in order, the dead ones behind them
  queue_order :
  assert property (order_ok)
  else $error("request queue order broken or a dead request ahead of a live one");

  push_behind_live :
  assert property (push_ok)
  else $error("request pushed over a live request or into a full queue");

  // A killed request never goes back to F1
  replay_not_killed :
  assert property (replay_ok)
  else $error("request queue replays a killed request");

  // Occupancy, stored pointers and their order
  count_matches :
  assert property (count_ok)
  else $error("request queue count differs from the held and dead requests");

  pointer_kept :
  assert property (ptr_ok)
  else $error("request queue changed the pointer of a held request");

  held_in_ftq_order :
  assert property (sorted_ok)
  else $error("held requests out of FTQ order");

  // Micro-op verdicts
  verdict_flags_match :
  assert property (verdict_ok)
  else $error("request queue pending, served, waiting or parked flag differs from the record");

  served_not_replayed :
  assert property (served_replay_ok)
  else $error("request queue replays a request that the micro-op cache served");

  parked_replay_after_decision :
  assert property (parked_replay_ok)
  else $error("request queue replays a parked request before its micro-op verdict");

  served_head_dropped :
  assert property (drop_ok)
  else $error("served request waiting at the head did not leave the request queue");

  // Demand walk owner
  walk_owner_waits :
  assert property (owner_wait_ok)
  else $error("demand walk owner left the queue, does not wait for its walk or is undecided");

  served_owns_no_walk :
  assert property (owner_served_ok)
  else $error("request served by the micro-op cache owns the demand walk");

  // Neighbour protocol
  answer_oldest :
  assert property (answer_ok)
  else $error("F2 answered a request other than the oldest held one, or one that waits");

  wait_held :
  assert property (wait_ok)
  else $error("F2 sent a request to wait that is not held or already waits");

  // F2 is outside the proof, so this rule is checked in simulation only
  served_parked_start_nothing :
  assert property (act_ok)
  else $error("F2 started a miss or walk for a parked or served request");

  walk_for_waiting_miss :
  assert property (walk_start_ok)
  else $error("demand walk started for a request not sent to wait for it or not decided a miss");

  hit_only_undecided :
  assert property (hit_once_ok)
  else $error("micro-op hit reported for a request already decided");

  push_after_space :
  assert property (accept_ok)
  else $error("request pushed without room when it was accepted");

  push_in_ftq_order :
  assert property (push_order_ok)
  else $error("request pushed older than a held request");

  kill_within_ftq :
  assert property (kill_window_ok)
  else $error("kill pointer more than one FTQ length from a held request");

  replay_taken_when_offered :
  assert property (take_ok)
  else $error("replay taken while none was offered");

`endif

endmodule
