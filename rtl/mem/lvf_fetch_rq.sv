// Fetch request queue

module lvf_fetch_rq
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // New request, written from F1 in the cycle after it was accepted
    input  logic     push,
    input  ftq_ptr_t push_ptr,
    input  vaddr_t   push_vaddr,
    input  logic     push_lookup,
    output rq_idx_t  push_idx,

    // Room for a request accepted this cycle, after this cycle's answer and kills
    output logic space,

    // Oldest request
    output rq_idx_t head,

    // Replay of the oldest waiting request
    output logic     replay_valid,
    output rq_idx_t  replay_idx,
    output ftq_ptr_t replay_ptr,
    output vaddr_t   replay_vaddr,
    input  logic     replay_take,

    // F2 outcome
    input rq_idx_t                f2_idx,
    input logic                   f2_answer,
    input logic                   f2_wait,
    input line_wait_t [LINES-1:0] f2_line_wait,
    input logic       [LINES-1:0] f2_axi_error,
    input logic                   f2_retry,
    input logic                   f2_walk_wait,
    input logic                   f2_park,

    // Results recorded for a request
    output logic [RQ_DEPTH-1:0][LINES-1:0] axi_error,
    output line_fault_t [RQ_DEPTH-1:0][LINES-1:0] walk_fault,

    // Demand walk owner
    input logic                    walk_issue,
    input logic        [LINES-1:0] walk_issue_lines,
    input logic                    walk_done,
    input line_fault_t             walk_result,

    // MSHR completions
    input logic [MSHRS-1:0] mshr_done,
    input logic [MSHRS-1:0] mshr_error,

    // Kills
    input logic     kill_valid,
    input logic     kill_all,
    input ftq_ptr_t kill_ptr,

    // Micro-op cache decisions
    input  logic                    uop_enable,
    input  logic                    uop_valid,
    input  ftq_ptr_t                uop_ptr,
    input  logic                    uop_hit,
    input  logic                    uop_miss_valid,
    input  ftq_ptr_t                uop_miss_ptr,
    output logic     [RQ_DEPTH-1:0] pending,
    output logic     [RQ_DEPTH-1:0] served
);

  typedef logic [RQ_DEPTH-1:0] rq_mask_t;

  rq_mask_t                                valid_q;
  rq_mask_t                                dead_q;
  rq_mask_t                                waiting_q;
  ftq_ptr_t    [  RQ_DEPTH-1:0]            ptr_q;
  vaddr_t      [  RQ_DEPTH-1:0]            vaddr_q;
  line_wait_t  [  RQ_DEPTH-1:0][LINES-1:0] line_wait_q;
  rq_mask_t                                retry_q;
  rq_mask_t                                walk_wait_q;
  rq_mask_t                                pending_q;
  rq_mask_t                                parked_q;
  rq_mask_t                                served_q;
  logic        [  RQ_DEPTH-1:0][LINES-1:0] axi_error_q;
  line_fault_t [  RQ_DEPTH-1:0][LINES-1:0] walk_fault_q;
  rq_idx_t                                 head_q;
  logic        [RQ_COUNT_W-1:0]            count_q;

  logic                                    owner_valid_q;
  rq_idx_t                                 owner_idx_q;
  logic        [     LINES-1:0]            owner_lines_q;

  assign head = head_q;
  assign pending = pending_q;
  assign served = served_q;

  // Remove the oldest request once the micro-op cache has served it and it waits in the queue.
  // It is never in F1 or F2 then, so no answer meets it.
  logic drop_head;

  assign drop_head  = valid_q[head_q] && !dead_q[head_q] && waiting_q[head_q] && served_q[head_q];
  assign axi_error  = axi_error_q;
  assign walk_fault = walk_fault_q;

  // Register the kill of each request and remove it in the next cycle, so that the kill ports
  // drive only the dead flags and the room check. Kills remove the youngest requests, so the dead
  // ones always sit at the end of the queue.
  rq_mask_t                  live;
  rq_mask_t                  killed;
  rq_mask_t                  answered;
  rq_mask_t                  younger;
  logic     [RQ_COUNT_W-1:0] dead_count;
  logic     [RQ_COUNT_W-1:0] live_count;
  logic                      push_younger;

  always_comb begin
    dead_count = '0;
    for (int i = 0; i < RQ_DEPTH; i++) begin
      answered[i] = (f2_answer && (f2_idx == rq_idx_t'(i))) ||
          (drop_head && (head_q == rq_idx_t'(i)));
      live[i] = valid_q[i] && !dead_q[i];
      younger[i] = live[i] && ftq_younger(ptr_q[i], kill_ptr);
      killed[i] = live[i] && !answered[i] && (kill_all || (kill_valid && younger[i]));
      dead_count = dead_count + RQ_COUNT_W'(dead_q[i]);
    end
  end

  assign push_idx = head_q + rq_idx_t'(count_q - dead_count);
  assign push_younger = ftq_younger(push_ptr, kill_ptr);

  // Check room from flops, and let a kill only widen it. An answer in this cycle is not counted,
  // which keeps the F2 lookup off req_ready. At most four requests are live, so a pointer kill
  // makes room exactly when it removes one of them, which needs no count.
  logic room;
  logic any_younger;

  assign live_count = count_q - dead_count + RQ_COUNT_W'(push) - RQ_COUNT_W'(drop_head);
  assign room = live_count < RQ_COUNT_W'(RQ_DEPTH);
  assign any_younger = (younger != '0) || (push && push_younger);
  assign space = room || kill_all || (kill_valid && any_younger);

  // Replay the first waiting request once its fills and walk are done. A waiting request is never
  // in F2, so its kill needs no answer term, which keeps the F2 lookup off req_ready.
  rq_mask_t ready;

  always_comb begin
    for (int i = 0; i < RQ_DEPTH; i++) begin
      ready[i] = waiting_q[i] && !line_wait_q[i][0].valid && !line_wait_q[i][1].valid &&
          !retry_q[i] && !walk_wait_q[i] && !(parked_q[i] && pending_q[i]) && !served_q[i];
    end
  end

  // A parked request that has been decided has sent no misses yet, so it replays as soon as it
  // is ready even when an older request still waits, and its misses overlap the older ones.
  always_comb begin
    logic found;
    logic seen;
    found = 1'b0;
    seen = 1'b0;
    replay_valid = 1'b0;
    replay_idx = head_q;
    for (int k = 0; k < RQ_DEPTH; k++) begin
      rq_idx_t i;
      i = head_q + rq_idx_t'(k);
      if (!found && live[i] && waiting_q[i] && (!seen || (ready[i] && parked_q[i]))) begin
        found = 1'b1;
        replay_idx = i;
        replay_valid = ready[i] && !kill_all && !(kill_valid && younger[i]);
      end
      if (live[i] && waiting_q[i]) seen = 1'b1;
    end
  end

  assign replay_ptr   = ptr_q[replay_idx];
  assign replay_vaddr = vaddr_q[replay_idx];

  // Queue order
  logic any_mshr_done;

  assign any_mshr_done = mshr_done != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_q  <= '0;
      count_q <= '0;
    end else begin
      head_q <= head_q + rq_idx_t'(f2_answer) + rq_idx_t'(drop_head);
      count_q <= count_q - dead_count - RQ_COUNT_W'(f2_answer) - RQ_COUNT_W'(drop_head) +
          RQ_COUNT_W'(push);
    end
  end

  // Request state
  for (genvar i = 0; i < RQ_DEPTH; i++) begin : g_entry
    logic pushed;
    logic at_f2;
    logic decided;
    logic dropped;

    assign pushed = push && (push_idx == rq_idx_t'(i));
    assign at_f2 = (f2_idx == rq_idx_t'(i));
    assign decided = (uop_valid && (pushed ? push_ptr : ptr_q[i]) == uop_ptr) ||
        (uop_miss_valid && (pushed ? push_ptr : ptr_q[i]) == uop_miss_ptr);
    assign dropped = drop_head && (head_q == rq_idx_t'(i));

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid_q[i] <= 1'b0;
        dead_q[i] <= 1'b0;
        waiting_q[i] <= 1'b0;
        retry_q[i] <= 1'b0;
        walk_wait_q[i] <= 1'b0;
        line_wait_q[i] <= '0;
        pending_q[i] <= 1'b0;
        served_q[i] <= 1'b0;
        parked_q[i] <= 1'b0;
      end else begin
        if (pushed) begin
          valid_q[i] <= 1'b1;
        end else if (dead_q[i] || (at_f2 && f2_answer) || dropped) begin
          valid_q[i] <= 1'b0;
        end

        // Micro-op decision, pending from the push until the decision or the disable
        if (pushed) begin
          pending_q[i] <= push_lookup && uop_enable && !decided;
          served_q[i]  <= uop_valid && uop_hit && push_ptr == uop_ptr;
        end else if (!valid_q[i] || dead_q[i] || (at_f2 && f2_answer) || dropped) begin
          pending_q[i] <= 1'b0;
          served_q[i]  <= 1'b0;
        end else if (decided) begin
          pending_q[i] <= 1'b0;
          served_q[i]  <= uop_valid && uop_hit && ptr_q[i] == uop_ptr;
        end else if (!uop_enable) begin
          pending_q[i] <= 1'b0;
        end

        // A request pushed in the kill cycle is older than the kill and dies with it
        if (pushed) begin
          dead_q[i] <= kill_all || (kill_valid && push_younger);
        end else begin
          dead_q[i] <= killed[i];
        end

        // Wait flags
        if (pushed || dead_q[i] || dropped || (replay_take && (replay_idx == rq_idx_t'(i)))) begin
          waiting_q[i] <= 1'b0;
        end else if (at_f2 && f2_wait) begin
          waiting_q[i] <= 1'b1;
        end

        if (pushed) begin
          parked_q[i] <= 1'b0;
        end else if (at_f2 && f2_wait) begin
          parked_q[i] <= f2_park;
        end

        if (pushed) begin
          retry_q[i] <= 1'b0;
        end else if (at_f2 && f2_wait) begin
          retry_q[i] <= f2_retry;
        end else if (any_mshr_done) begin
          retry_q[i] <= 1'b0;
        end

        if (pushed) begin
          walk_wait_q[i] <= 1'b0;
        end else if (at_f2 && f2_wait) begin
          walk_wait_q[i] <= f2_walk_wait;
        end else if (walk_done) begin
          walk_wait_q[i] <= 1'b0;
        end

        for (int l = 0; l < LINES; l++) begin
          if (pushed) begin
            line_wait_q[i][l] <= '0;
          end else if (at_f2 && f2_wait) begin
            line_wait_q[i][l] <= f2_line_wait[l];
          end else if (mshr_done[line_wait_q[i][l].id]) begin
            line_wait_q[i][l].valid <= 1'b0;
          end
        end
      end
    end

    // Recorded faults stay until the request leaves
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        axi_error_q[i]  <= '0;
        walk_fault_q[i] <= '0;
      end else if (pushed) begin
        axi_error_q[i]  <= '0;
        walk_fault_q[i] <= '0;
      end else begin
        for (int l = 0; l < LINES; l++) begin
          if ((at_f2 && f2_wait && f2_axi_error[l]) ||
              (line_wait_q[i][l].valid && mshr_error[line_wait_q[i][l].id])) begin
            axi_error_q[i][l] <= 1'b1;
          end
          if (walk_done && owner_valid_q && (owner_idx_q == rq_idx_t'(i)) && owner_lines_q[l] &&
              walk_result.valid) begin
            walk_fault_q[i][l] <= walk_result;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      if (pushed) begin
        ptr_q[i]   <= push_ptr;
        vaddr_q[i] <= push_vaddr;
      end
    end
  end

  // Owner of the demand walk, told of a walker fault
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owner_valid_q <= 1'b0;
      owner_idx_q   <= '0;
      owner_lines_q <= '0;
    end else if (walk_issue) begin
      owner_valid_q <= 1'b1;
      owner_idx_q   <= f2_idx;
      owner_lines_q <= walk_issue_lines;
    end else if (walk_done || (owner_valid_q && dead_q[owner_idx_q])) begin
      owner_valid_q <= 1'b0;
    end
  end

endmodule
