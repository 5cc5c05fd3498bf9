// Return stack

module lvf_ras
  import lvf_pkg::*;
  import lvf_ras_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // s1 block and its snapshot
    input  logic       s1_valid,
    output ras_state_t s1_state,
    output logic       full,

    // s2 block
    input  logic        s2_valid,
    input  ras_action_t s2_action,
    output vaddr_t      s2_top,

    // s3 block
    input  logic        s3_override,
    input  ras_action_t s3_action,
    output vaddr_t      s3_top,

    // Restart after a redirect
    input logic        restart_valid,
    input ras_state_t  restart_state,
    input ras_action_t restart_action,

    // Committed blocks, with the slot pointer before each
    input logic        commit_valid,
    input ras_slot_t   commit_tosw,
    input ras_action_t commit_action
);

  // Speculative slots
  ras_entry_t                   slots_q          [RAS_ENTRIES];
  ras_state_t                   state_q;
  ras_slot_t                    bos_q;

  // State before the s3 block, and after its pop
  ras_state_t                   s3_before_q;
  ras_state_t                   s3_popped_q;

  // Committed stack
  vaddr_t                       commit_stack_q   [RAS_ENTRIES];
  ras_idx_t                     commit_ptr_q;
  logic       [RAS_COUNT_W-1:0] commit_count_q;

  // Committed events, read by the testbench only
  // verilator lint_off UNUSEDSIGNAL
  logic                         commit_push;
  logic                         commit_pop;
  vaddr_t                       commit_push_addr;
  // verilator lint_on UNUSEDSIGNAL

  ras_state_t                   s2_popped;
  ras_state_t                   s2_after;
  ras_state_t                   s3_after;
  ras_state_t                   restart_popped;
  ras_state_t                   restart_after;
  ras_state_t                   state_next;
  logic                         slot_write;
  ras_slot_t                    slot_write_slot;
  ras_entry_t                   slot_write_data;
  logic                         no_free_slot;

  // The helpers below read only some fields of their arguments.
  // verilator lint_off UNUSEDSIGNAL

  // Pop one entry off a state. The slot below comes from the linked list
  // while it is live and from the committed stack otherwise.
  function automatic ras_state_t pop_state(ras_state_t state, ras_slot_t bos);
    ras_state_t next;
    ras_entry_t top_slot;
    logic       top_live;
    logic       below_live;
    ras_idx_t   below_ssp;
    top_slot = slots_q[state.tosr[RAS_IDX_W-1:0]];
    top_live = ras_live(state.tosr, state.tosr_valid, bos, state.tosw);
    below_ssp = state.ssp - RAS_IDX_W'(1);
    next = state;
    next.ssp = below_ssp;
    next.tosr = top_live ? top_slot.nos : state.tosr;
    next.tosr_valid = top_live && top_slot.nos_valid;
    below_live = ras_live(next.tosr, next.tosr_valid, bos, state.tosw);
    next.top = below_live ? slots_q[next.tosr[RAS_IDX_W-1:0]].addr : commit_stack_q[below_ssp];
    return next;
  endfunction

  // Apply a block's action, given the state and the same state popped
  function automatic ras_state_t apply_action(ras_state_t state, ras_state_t popped,
                                              ras_action_t action);
    ras_state_t next;
    next = action.pop ? popped : state;
    if (action.push) begin
      next.ssp        = next.ssp + RAS_IDX_W'(1);
      next.tosr       = state.tosw;
      next.tosr_valid = 1'b1;
      next.tosw       = state.tosw + RAS_SLOT_W'(1);
      next.top        = action.addr;
    end
    return next;
  endfunction

  // Form the slot a push writes, below the state after any pop
  function automatic ras_entry_t push_entry(ras_state_t state, ras_state_t popped,
                                            ras_action_t action, ras_slot_t bos);
    ras_entry_t entry;
    ras_state_t below;
    below = action.pop ? popped : state;
    entry.addr = action.addr;
    entry.nos = below.tosr;
    entry.nos_valid = ras_live(below.tosr, below.tosr_valid, bos, state.tosw);
    return entry;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Candidate states for each source
  always_comb begin
    s2_popped      = pop_state(state_q, bos_q);
    s2_after       = apply_action(state_q, s2_popped, s2_action);
    s3_after       = apply_action(s3_before_q, s3_popped_q, s3_action);
    restart_popped = pop_state(restart_state, bos_q);
    restart_after  = apply_action(restart_state, restart_popped, restart_action);
  end

  // Pick the next state and the slot written, by the priority of s0
  always_comb begin
    state_next      = state_q;
    slot_write      = 1'b0;
    slot_write_slot = state_q.tosw;
    slot_write_data = push_entry(state_q, s2_popped, s2_action, bos_q);
    if (restart_valid) begin
      state_next      = restart_after;
      slot_write      = restart_action.push;
      slot_write_slot = restart_state.tosw;
      slot_write_data = push_entry(restart_state, restart_popped, restart_action, bos_q);
    end else if (s3_override) begin
      state_next      = s3_after;
      slot_write      = s3_action.push;
      slot_write_slot = s3_before_q.tosw;
      slot_write_data = push_entry(s3_before_q, s3_popped_q, s3_action, bos_q);
    end else if (s2_valid) begin
      state_next = s2_after;
      slot_write = s2_action.push;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q <= '0;
    end else begin
      state_q <= state_next;
    end
  end

  always_ff @(posedge clk) begin
    if (slot_write) begin
      slots_q[slot_write_slot[RAS_IDX_W-1:0]] <= slot_write_data;
    end
  end

  // Carry the s2 block's state into s3
  always_ff @(posedge clk) begin
    s3_before_q <= state_q;
    s3_popped_q <= s2_popped;
  end

  // The s1 block sees the state after the s2 block
  always_comb begin
    s1_state = s2_valid ? s2_after : state_q;
  end

  // Compare the fill with and without the s2 push, and let the late push pick
  logic now_full;
  logic push_full;

  assign now_full = ras_slot_t'(state_q.tosw - bos_q) == ras_slot_t'(RAS_ENTRIES);
  assign push_full = ras_slot_t'(state_q.tosw + RAS_SLOT_W'(1) - bos_q) == ras_slot_t'(RAS_ENTRIES);
  assign no_free_slot = (s2_valid && s2_action.push) ? push_full : now_full;
  assign full = s1_valid && no_free_slot;

  assign s2_top = state_q.top;
  assign s3_top = s3_before_q.top;

  // Committed stack: pop, then push
  assign commit_pop = commit_valid && commit_action.pop;
  assign commit_push = commit_valid && commit_action.push;
  assign commit_push_addr = commit_action.addr;

  // Free the slots of every older block. The block's own push is freed by the
  // next one, because taking bos from the snapshot rather than counting pushes
  // stays right when prediction and commit classify a jump differently.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bos_q <= '0;
    end else if (commit_valid) begin
      bos_q <= commit_tosw;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      commit_ptr_q   <= '0;
      commit_count_q <= '0;
      for (int e = 0; e < RAS_ENTRIES; e++) begin
        commit_stack_q[e] <= '0;
      end
    end else if (commit_valid) begin
      ras_idx_t                   ptr;
      logic     [RAS_COUNT_W-1:0] count;
      ptr   = commit_ptr_q;
      count = commit_count_q;
      if (commit_action.pop) begin
        ptr = ptr - RAS_IDX_W'(1);
        if (count != '0) count = count - RAS_COUNT_W'(1);
      end
      if (commit_action.push) begin
        ptr = ptr + RAS_IDX_W'(1);
        if (count != RAS_COUNT_W'(RAS_ENTRIES)) count = count + RAS_COUNT_W'(1);
        commit_stack_q[ptr] <= commit_action.addr;
      end
      commit_ptr_q   <= ptr;
      commit_count_q <= count;
    end
  end

endmodule
