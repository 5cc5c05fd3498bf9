// FTQ progress checker

module lvf_ftq_progress_checker
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64,
    // Cycles an entry may wait at ifu_ptr while the IFU is ready
    parameter int unsigned SEND_BOUND = 0
) (
    input logic     clk,
    input logic     rst_n,
    input ftq_ptr_t bpu_ptr,
    input ftq_ptr_t ifu_ptr,
    input ftq_ptr_t commit_ptr,
    input logic     req_ready,
    input logic     req_fire,
    input logic     redirect_fire,
    input logic     override_fire,
    input logic     be_valid,
    input ftq_ptr_t be_ptr,
    input logic     s2_valid,
    input logic     s2_override,
    input ftq_ptr_t s2_ptr,
    input logic     s3_valid,
    input logic     s3_override,
    input ftq_ptr_t s3_ptr,
    input logic     wb_valid,
    input logic     wb_redirect,
    input ftq_ptr_t wb_ptr,
    input logic     restart_valid,
    input ftq_ptr_t restart_ptr
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);
  localparam int unsigned POS_W = IDX_W + 1;

  typedef logic [POS_W-1:0] pos_t;

  function automatic pos_t pos(ftq_ptr_t ptr);
    return {ptr.wrap, ptr.idx[IDX_W-1:0]};
  endfunction

  pos_t ifu_age;
  pos_t bpu_age;
  pos_t wb_age;
  pos_t s2_age;
  pos_t s3_age;

  assign ifu_age = pos(ifu_ptr) - pos(commit_ptr);
  assign bpu_age = pos(bpu_ptr) - pos(commit_ptr);
  assign wb_age  = pos(wb_ptr) - pos(commit_ptr);
  assign s2_age  = pos(s2_ptr) - pos(commit_ptr);
  assign s3_age  = pos(s3_ptr) - pos(commit_ptr);

  // An entry waits at ifu_ptr with the IFU ready and no redirect or override
  logic waiting;

  assign waiting = ifu_age < bpu_age && req_ready && !redirect_fire && !override_fire;

  // Find the override that wins the cycle, s3 ahead of s2, for a live entry
  logic s3_overrides;
  logic s2_overrides;
  logic ifu_overridden;

  assign s3_overrides   = s3_valid && s3_override && s3_age < bpu_age;
  assign s2_overrides   = !s3_overrides && s2_valid && s2_override && s2_age < bpu_age;
  assign ifu_overridden = (s3_overrides && wb_age > s3_age) || (s2_overrides && wb_age > s2_age);

  // A redirect that the FTQ must take: a back-end redirect, or an IFU
  // redirect of a sent entry when no back-end redirect is offered and the
  // winning override does not name an older entry
  logic     asked;
  ftq_ptr_t asked_ptr;

  assign asked = be_valid || (wb_valid && wb_redirect && wb_age < ifu_age && !ifu_overridden);
  assign asked_ptr = be_valid ? be_ptr : wb_ptr;

`ifdef LVF_FORMAL

  localparam int unsigned WAIT_W = $clog2(SEND_BOUND + 2);

  // Count the cycles an entry waits unsent
  logic [WAIT_W-1:0] wait_cycles;

  always_ff @(posedge clk) begin
    if (!rst_n || !waiting || req_fire) begin
      wait_cycles <= '0;
    end else if (wait_cycles <= WAIT_W'(SEND_BOUND)) begin
      wait_cycles <= wait_cycles + WAIT_W'(1);
    end
  end

  // Last cycle's redirect
  logic     asked_q;
  ftq_ptr_t asked_ptr_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      asked_q     <= 1'b0;
      asked_ptr_q <= '0;
    end else begin
      asked_q     <= asked;
      asked_ptr_q <= asked_ptr;
    end
  end

  logic send_ok;
  logic restart_ok;

  assign send_ok = !waiting || req_fire || wait_cycles < WAIT_W'(SEND_BOUND);
  assign restart_ok = restart_valid == asked_q && (!asked_q || restart_ptr == asked_ptr_q);

  assert property (@(posedge clk) !rst_n || send_ok);
  assert property (@(posedge clk) !rst_n || restart_ok);

`ifdef LVF_FORMAL_COVER

  logic fired_q;
  logic be_asked_q;
  logic dropped;

  assign dropped = wb_valid && wb_redirect && wb_age < ifu_age && !be_valid && ifu_overridden;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fired_q    <= 1'b0;
      be_asked_q <= 1'b0;
    end else begin
      fired_q    <= waiting && req_fire;
      be_asked_q <= asked && be_valid;
    end
  end

  // Sends back to back, a restart after each kind of redirect, and an IFU
  // redirect that an override of an older entry drops
  reach_send_streak :
  cover property (@(posedge clk) rst_n && fired_q && waiting && req_fire);
  reach_backend_restart :
  cover property (@(posedge clk) rst_n && asked_q && be_asked_q && restart_valid);
  reach_ifu_restart :
  cover property (@(posedge clk) rst_n && asked_q && !be_asked_q && restart_valid);
  reach_ifu_overridden :
  cover property (@(posedge clk) rst_n && dropped && override_fire);

`endif

`else

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Bounded send, and a restart in the cycle after each redirect that the
  // FTQ must take and at no other time
  send_within_bound :
  assert property (not ((waiting && !req_fire) [* SEND_BOUND + 1]))
  else $error("FTQ entry waited unsent with the IFU ready");

  restart_next_cycle :
  assert property (asked |=> restart_valid && restart_ptr == $past(asked_ptr))
  else $error("BPU restart late or for another entry after a redirect");

  restart_only_when_asked :
  assert property (restart_valid |-> $past(asked))
  else $error("BPU restart without a redirect that the FTQ must take");

`endif

endmodule
