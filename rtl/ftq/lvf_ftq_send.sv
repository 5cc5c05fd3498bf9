// FTQ registered request start PCs

module lvf_ftq_send
  import lvf_pkg::*;
#(
    parameter int unsigned ENTRIES = 64
) (
    input logic clk,

    // Fetch request pointer, the entry after it, and the step
    input logic   [FTQ_IDX_W-1:0] ifu_idx,
    input logic   [FTQ_IDX_W-1:0] ifu_after_idx,
    input vaddr_t                 ifu_after_start_pc,
    input logic                   req_step,

    // Prefetch pointer, the entry after it, and the step
    input logic   [FTQ_IDX_W-1:0] pf_idx,
    input logic   [FTQ_IDX_W-1:0] pf_after_idx,
    input vaddr_t                 pf_after_start_pc,
    input logic                   pf_step,

    // Writes of the fetch targets in this cycle
    input logic                   enq_write,
    input logic   [FTQ_IDX_W-1:0] enq_idx,
    input vaddr_t                 enq_start_pc,
    input logic                   s3_write,
    input logic   [FTQ_IDX_W-1:0] s3_idx,
    input vaddr_t                 s3_start_pc,
    input logic                   s2_write,
    input logic   [FTQ_IDX_W-1:0] s2_idx,
    input vaddr_t                 s2_start_pc,

    output vaddr_t req_start_pc,
    output vaddr_t pf_req_start_pc
);

  localparam int unsigned IDX_W = $clog2(ENTRIES);

  typedef logic [IDX_W-1:0] slot_t;

  // Writes of this cycle, gathered for the lookups
  typedef struct packed {
    logic   enq;
    slot_t  enq_slot;
    vaddr_t enq_pc;
    logic   s3;
    slot_t  s3_slot;
    vaddr_t s3_pc;
    logic   s2;
    slot_t  s2_slot;
    vaddr_t s2_pc;
  } writes_t;

  writes_t writes;

  assign writes = '{
          enq: enq_write,
          enq_slot: enq_idx[IDX_W-1:0],
          enq_pc: enq_start_pc,
          s3: s3_write,
          s3_slot: s3_idx[IDX_W-1:0],
          s3_pc: s3_start_pc,
          s2: s2_write,
          s2_slot: s2_idx[IDX_W-1:0],
          s2_pc: s2_start_pc
      };

  // Start PC of a slot after this cycle's writes, in the target queue's
  // order. The stage results pass through without their override and
  // redirect checks, which come late from the BPU. A result that the target
  // queue drops comes only with a redirect, and then both pointers move to
  // bpu_ptr and the registers are reloaded before they are read.
  function automatic vaddr_t written_pc(slot_t slot, vaddr_t current, writes_t w);
    if (w.enq && w.enq_slot == slot) begin
      return w.enq_pc;
    end else if (w.s3 && w.s3_slot == slot) begin
      return w.s3_pc;
    end else if (w.s2 && w.s2_slot == slot) begin
      return w.s2_pc;
    end
    return current;
  endfunction

  // Select the next start PCs. A pointer that holds keeps its register, which
  // holds its entry's start PC whenever the entry is live, and a pointer that
  // steps takes the entry after it. Any other move lands on an entry that is
  // not yet written, and the enqueue that writes it passes its start PC
  // through while the pointer holds.
  vaddr_t req_start_pc_q;
  vaddr_t pf_start_pc_q;
  vaddr_t req_step_pc;
  vaddr_t req_hold_pc;
  vaddr_t pf_step_pc;
  vaddr_t pf_hold_pc;

  assign req_step_pc = written_pc(ifu_after_idx[IDX_W-1:0], ifu_after_start_pc, writes);
  assign req_hold_pc = written_pc(ifu_idx[IDX_W-1:0], req_start_pc_q, writes);
  assign pf_step_pc  = written_pc(pf_after_idx[IDX_W-1:0], pf_after_start_pc, writes);
  assign pf_hold_pc  = written_pc(pf_idx[IDX_W-1:0], pf_start_pc_q, writes);

  always_ff @(posedge clk) begin
    req_start_pc_q <= req_step ? req_step_pc : req_hold_pc;
    pf_start_pc_q  <= pf_step ? pf_step_pc : pf_hold_pc;
  end

  assign req_start_pc    = req_start_pc_q;
  assign pf_req_start_pc = pf_start_pc_q;

endmodule
