// Request queue proof harness

module lvf_rq_formal
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    accept_want,
    input ftq_ptr_t                push_ptr,
    input logic                    push_lookup,
    input logic                    replay_want,
    input rq_idx_t                 f2_idx,
    input logic                    f2_answer,
    input logic                    f2_wait,
    input line_wait_t  [LINES-1:0] f2_line_wait,
    input logic        [LINES-1:0] f2_axi_error,
    input logic                    f2_retry,
    input logic                    f2_walk_wait,
    input logic                    f2_park,
    input logic                    walk_issue,
    input logic        [LINES-1:0] walk_issue_lines,
    input logic                    walk_done,
    input line_fault_t             walk_result,
    input logic        [MSHRS-1:0] mshr_done,
    input logic        [MSHRS-1:0] mshr_error,
    input logic                    kill_valid,
    input logic                    kill_all,
    input ftq_ptr_t                kill_ptr,
    input logic                    uop_enable,
    input logic                    uop_valid,
    input ftq_ptr_t                uop_ptr,
    input logic                    uop_hit,
    input logic                    uop_miss_valid,
    input ftq_ptr_t                uop_miss_ptr
);

  // A request is accepted when F0 has room and no replay is offered, and is
  // pushed in the next cycle
  logic    push_q;
  logic    space;
  logic    replay_valid;
  rq_idx_t replay_idx;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      push_q <= 1'b0;
    end else begin
      push_q <= accept_want && space && !replay_valid;
    end
  end

  /* verilator lint_off PINCONNECTEMPTY */
  lvf_fetch_rq u_rq (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (push_q),
      .push_ptr        (push_ptr),
      .push_vaddr      ('0),
      .push_lookup     (push_lookup),
      .push_idx        (),
      .space           (space),
      .head            (),
      .replay_valid    (replay_valid),
      .replay_idx      (replay_idx),
      .replay_ptr      (),
      .replay_vaddr    (),
      .replay_take     (replay_want && replay_valid),
      .f2_idx          (f2_idx),
      .f2_answer       (f2_answer),
      .f2_wait         (f2_wait),
      .f2_line_wait    (f2_line_wait),
      .f2_axi_error    (f2_axi_error),
      .f2_retry        (f2_retry),
      .f2_walk_wait    (f2_walk_wait),
      .f2_park         (f2_park),
      .axi_error       (),
      .walk_fault      (),
      .walk_issue      (walk_issue),
      .walk_issue_lines(walk_issue_lines),
      .walk_done       (walk_done),
      .walk_result     (walk_result),
      .mshr_done       (mshr_done),
      .mshr_error      (mshr_error),
      .kill_valid      (kill_valid),
      .kill_all        (kill_all),
      .kill_ptr        (kill_ptr),
      .uop_enable      (uop_enable),
      .uop_valid       (uop_valid),
      .uop_ptr         (uop_ptr),
      .uop_hit         (uop_hit),
      .uop_miss_valid  (uop_miss_valid),
      .uop_miss_ptr    (uop_miss_ptr),
      .pending         (),
      .served          ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Start every trace in reset
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

endmodule
