// Merge of the two fetch paths at the entry of F5

module lvf_fetch_merge
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Redirects and kills of this cycle
    input logic     be_flush,
    input ftq_ptr_t flush_ptr,
    input logic     ifu_redirect,
    input ftq_ptr_t redirect_ptr,
    input logic     override,
    input ftq_ptr_t override_ptr,

    // F5 and the block that left it last
    input logic      f5_valid,
    input logic      f5_final,
    input logic      f5_written,
    input logic      enq_ready,
    input ftq_ptr_t  f5_ptr,
    input vaddr_t    f5_start_pc,
    input pc_upper_t f5_upper_inc,
    input logic      f5_spill,
    input logic      spill_valid,
    input ftq_ptr_t  spill_ptr,
    input vaddr_t    last_seq_pc,

    // Cache-path candidate in F4
    input  logic     f4_valid,
    input  logic     f4_killed,
    input  ftq_ptr_t f4_ptr,
    input  vaddr_t   f4_start_pc,
    input  logic     f4_fault,
    output logic     f4_dead,
    output logic     f4_leave,
    output logic     f4_skip,
    output logic     f4_move,

    // Micro-op candidate in U3
    input  logic     u3_valid,
    input  ftq_ptr_t u3_ptr,
    input  vaddr_t   u3_start_pc,
    input  logic     u3_found,
    input  logic     u3_skip,
    input  logic     u3_data_bad,
    output logic     u3_decide,
    output logic     u3_take,
    output logic     u3_pick,

    // Next block in FTQ order, and the F5 read
    output ftq_ptr_t next_ptr,
    output logic     f5_load,
    output logic     f5_capture,
    output ftq_ptr_t chk_ptr
);

  ftq_ptr_t next_ptr_q;
  logic     can_load;
  vaddr_t   ahead_seq_pc;

  assign next_ptr = next_ptr_q;

  // Read the prediction of the block in F5 until it is final, else of the block to enter
  assign chk_ptr = (f5_valid && !f5_final) ? f5_ptr : next_ptr_q;
  // A block enters only behind a final one, which completes whenever it is written back and
  // the buffer has room, so the entry needs no FTQ read of this cycle
  assign can_load = !f5_valid || (f5_final && f5_written && enq_ready);

  assign ahead_seq_pc = f5_valid ? seq_pc(f5_start_pc, f5_upper_inc) : last_seq_pc;

  // Return whether the block ahead of ptr spilled into a block that starts at start
  function automatic logic ahead_spilled(
      ftq_ptr_t ptr, vaddr_t start, logic f5_valid_now, ftq_ptr_t ahead_ptr, logic f5_spill_now,
      logic spill_valid_now, ftq_ptr_t spill_ptr_now, vaddr_t ahead_seq);
    logic spill;
    if (f5_valid_now) begin
      spill = f5_spill_now && ftq_ptr_inc(ahead_ptr) == ptr;
    end else begin
      spill = spill_valid_now && ftq_ptr_inc(spill_ptr_now) == ptr;
    end
    return spill && start == ahead_seq;
  endfunction

  function automatic logic stage_killed(ftq_ptr_t ptr, logic all, logic redirect,
                                        ftq_ptr_t redirect_at, logic override_now,
                                        ftq_ptr_t override_at);
    return all || (redirect && ftq_younger(ptr, redirect_at)) ||
        (override_now && ftq_younger(ptr, override_at));
  endfunction

  // Cache-path candidate
  assign f4_dead = f4_valid && ftq_younger(next_ptr_q, f4_ptr);
  assign f4_skip = !f4_fault && ahead_spilled(
      f4_ptr, f4_start_pc, f5_valid, f5_ptr, f5_spill, spill_valid, spill_ptr, ahead_seq_pc
  );

  // Micro-op candidate: found lines whose skip agrees with the block ahead
  logic u3_dead;
  logic u3_killed;
  logic u3_turn;
  logic u3_usable;

  assign u3_dead = ftq_younger(next_ptr_q, u3_ptr);
  assign u3_killed = stage_killed(
      u3_ptr, be_flush, ifu_redirect, redirect_ptr, override, override_ptr
  );
  assign u3_turn = u3_ptr == next_ptr_q && can_load;
  assign u3_usable = !u3_data_bad && u3_skip == ahead_spilled(
      u3_ptr, u3_start_pc, f5_valid, f5_ptr, f5_spill, spill_valid, spill_ptr, ahead_seq_pc
  );

  assign u3_decide = u3_valid && (!u3_found || u3_dead || u3_turn);
  assign u3_pick = u3_valid && u3_found && u3_turn && u3_usable;
  assign u3_take = u3_pick && !u3_killed;
  assign f4_move   = f4_valid && !f4_killed && !f4_dead && f4_ptr == next_ptr_q &&
      can_load && !u3_take;
  assign f5_load = f4_move || u3_take;

  // Capture the F5 data whenever a candidate has its turn. The kills wait for the s3 override
  // and gate only f5_load, so they stay off the enables of the wide F5 registers. A killed
  // block leaves F5 empty, and nothing reads the data of an empty F5.
  assign f5_capture = u3_pick || f4_leave;

  // F4 empties when its block enters F5, when U3's copy does, or when a kill removes it, so
  // F3 waits neither for the choice between the copies nor for the kills
  assign f4_leave = f4_valid && f4_ptr == next_ptr_q && can_load;

  // Step to the next block as one enters F5. A block may have entered behind an IFU redirect
  // before it acts, so the redirect sets the pointer back to the entry after its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_ptr_q <= '0;
    end else if (be_flush) begin
      next_ptr_q <= ftq_ptr_inc(flush_ptr);
    end else if (ifu_redirect) begin
      next_ptr_q <= ftq_ptr_inc(redirect_ptr);
    end else if (f5_load) begin
      next_ptr_q <= ftq_ptr_inc(next_ptr_q);
    end
  end

endmodule
