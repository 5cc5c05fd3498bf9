// Fetch-directed prefetcher

module lvf_prefetch
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic flush,

    // Blocks offered by the FTQ at pf_ptr
    input  logic     pf_req_valid,
    output logic     pf_req_ready,
    input  ftq_ptr_t pf_req_ptr,
    input  vaddr_t   pf_req_start_pc,

    // Demand requests accepted by the memory side
    input logic     demand_valid,
    input ftq_ptr_t demand_ptr,

    // ITLB prefetch port and walk
    output logic         tlb_valid,
    output vaddr_t       tlb_vaddr,
    input  itlb_result_t tlb_result,
    output logic         walk_valid,
    output vpn_t         walk_vpn,
    input  logic         walk_ready,

    // Tag probe
    input  logic probe_free,
    output logic probe_read,
    output set_t probe_set,
    output ppn_t probe_ppn,
    input  logic probe_hit,

    // PMP check of the probed line
    output line_addr_t pmp_line,
    input  logic       pmp_allow,

    // MSHRs
    input  logic      fill_valid,
    input  mshr_key_t fill_key,
    output logic      mshr_valid,
    output mshr_key_t mshr_key,
    input  logic      mshr_present,
    input  logic      mshr_alloc
);

  typedef logic [VADDR_W-LINE_OFFSET_W-1:0] vline_t;
  typedef logic [FTQ_IDX_W:0] ftq_pos_t;

  // Stage registers
  logic      last_valid_q;
  vline_t    last_line_q;
  logic      p1_valid_q;
  vaddr_t    p1_vaddr_q;
  logic      p1_walked_q;
  logic      p1_next_q;
  vline_t    p1_next_line_q;
  logic      p2_valid_q;
  ppn_t      p2_ppn_q;
  set_t      p2_set_q;
  logic      p3_valid_q;
  mshr_key_t p3_key_q;

  // P0: take a block, but probe each line only once in a row. A block whose window crosses
  // into the next line prefetches that line too, after the first.
  vline_t    pf_line;
  vline_t    pf_next_line;
  logic      pf_cross;
  logic      take;
  logic      same_line;

  assign pf_line = pf_req_start_pc[VADDR_W-1:LINE_OFFSET_W];
  assign pf_next_line = pf_line + vline_t'(1);
  assign pf_cross = pf_req_start_pc[LINE_OFFSET_W-1];
  assign take = pf_req_valid && pf_req_ready;

  // Leave the next blocks to the demand fetch, which asks for them soon. Its own misses then take
  // the reserved MSHRs while the prefetches read further ahead.
  ftq_ptr_t demand_q;
  ftq_pos_t ahead;
  logic     near;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      demand_q <= '0;
    end else if (demand_valid) begin
      demand_q <= demand_ptr;
    end
  end

  assign ahead = ftq_pos_t'(pf_req_ptr) - ftq_pos_t'(demand_q);
  assign near = ahead <= ftq_pos_t'(PREFETCH_DISTANCE);
  assign same_line = last_valid_q && (pf_line == last_line_q);

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !enable) begin
      last_valid_q <= 1'b0;
    end else if (take) begin
      last_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (take) last_line_q <= pf_cross ? pf_next_line : pf_line;
  end

  // P1: translate, then probe when the tags and the stages behind are free
  set_t p1_set;
  logic p1_walk;
  logic p1_wait_walk;
  logic p1_skip;
  logic p1_advance;
  logic p1_leave;

  assign p1_set = p1_vaddr_q[LINE_OFFSET_W+:SET_W];

  assign tlb_valid = p1_valid_q && enable;
  assign tlb_vaddr = p1_vaddr_q;

  assign p1_walk = tlb_result.miss && !p1_walked_q && walk_ready;
  assign p1_wait_walk = tlb_result.miss && p1_walked_q && !walk_ready;
  assign p1_skip = tlb_result.exc_valid || (tlb_result.miss && !p1_walk && !p1_wait_walk);
  assign p1_advance = probe_read && !tlb_result.miss && !tlb_result.exc_valid;
  assign p1_leave = p1_skip || p1_advance;

  assign walk_valid = tlb_valid && p1_walk;
  assign walk_vpn = p1_vaddr_q[12+:VPN_W];

  // Read the tags whether or not the lookup hits, which keeps the ITLB off the tag addresses
  assign probe_read = tlb_valid && probe_free && !p2_valid_q && !p3_valid_q;
  assign probe_set = p1_set;

  assign pf_req_ready = rst_n && enable && (!p1_valid_q || (p1_leave && !p1_next_q));

  // Load the second line of a crossing block into P1 as the first one leaves. When the first
  // line was the last one handled, the second line goes first.
  always_ff @(posedge clk) begin
    if (!rst_n || flush || !enable) begin
      p1_valid_q <= 1'b0;
      p1_next_q  <= 1'b0;
    end else if (take) begin
      p1_valid_q <= !near && (!same_line || pf_cross);
      p1_next_q  <= !near && !same_line && pf_cross;
    end else if (p1_leave && p1_next_q) begin
      p1_next_q <= 1'b0;
    end else if (p1_leave) begin
      p1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      p1_vaddr_q     <= same_line ? {pf_next_line, LINE_OFFSET_W'(0)} : pf_req_start_pc;
      p1_next_line_q <= pf_next_line;
      p1_walked_q    <= 1'b0;
    end else if (p1_leave && p1_next_q) begin
      p1_vaddr_q  <= {p1_next_line_q, LINE_OFFSET_W'(0)};
      p1_walked_q <= 1'b0;
    end else if (walk_valid) begin
      p1_walked_q <= 1'b1;
    end
  end

  // P2: tag compare and PMP check. A fill of the line now means its tags were read too early.
  mshr_key_t p2_key;
  logic      p2_refilled;

  assign probe_ppn = p2_ppn_q;
  assign pmp_line = {p2_ppn_q, p2_set_q[PAGE_LINE_W-1:0]};
  assign p2_key = '{ppn: p2_ppn_q, set: p2_set_q};
  assign p2_refilled = fill_valid && (fill_key == p2_key);

  // P3: wait for an MSHR, or drop when the line is already on its way
  logic p3_leave;

  assign mshr_valid = p3_valid_q && enable;
  assign mshr_key   = p3_key_q;
  assign p3_leave   = mshr_present || mshr_alloc;

  always_ff @(posedge clk) begin
    if (!rst_n || flush || !enable) begin
      p2_valid_q <= 1'b0;
      p3_valid_q <= 1'b0;
    end else begin
      p2_valid_q <= p1_advance;
      if (p2_valid_q) p3_valid_q <= !probe_hit && pmp_allow && !p2_refilled;
      else if (p3_leave) p3_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (p1_advance) begin
      p2_ppn_q <= tlb_result.ppn;
      p2_set_q <= p1_set;
    end
    if (p2_valid_q) p3_key_q <= p2_key;
  end

  // A skip needs no cause, and a prefetch no G bit
  exc_cause_e unused_cause;
  logic       unused_global;
  assign unused_cause  = tlb_result.exc_cause;
  assign unused_global = tlb_result.global_page;

endmodule
