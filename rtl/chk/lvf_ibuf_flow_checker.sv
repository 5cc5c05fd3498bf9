// Instruction buffer flow checker

module lvf_ibuf_flow_checker
  import lvf_pkg::*;
(
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  flush_valid,
    input logic                                  flush_backend,
    input logic                                  enq_valid,
    input logic                                  enq_ready,
    input logic   [  IFU_OPS_MAX-1:0]            enq_mask,
    input fe_op_t [  IFU_OPS_MAX-1:0]            enq_ops,
    input logic                                  empty,
    input logic   [DELIVER_LANES-1:0]            dlv_valid,
    input logic                                  dlv_ready,
`ifdef LVF_FORMAL
    // Buffer state, read only by the proof's lemmas
    input fe_op_t                                entries    [IBUF_ENTRIES/IFU_OPS_MAX][IFU_OPS_MAX],
    input logic   [$clog2(IBUF_ENTRIES/IFU_OPS_MAX)-1:0] rd_row,
    input logic   [$clog2(IBUF_ENTRIES/IFU_OPS_MAX)-1:0] wr_row,
    input logic   [$clog2(IFU_OPS_MAX)-1:0]      rd_bank,
    input logic   [$clog2(IFU_OPS_MAX)-1:0]      wr_bank,
    input logic   [$clog2(IBUF_ENTRIES+1)-1:0]   count,
    input logic   [DELIVER_LANES-1:0]            dlv_valid_q,
`endif
    input fe_op_t [DELIVER_LANES-1:0]            dlv_op
);

  logic flush_now;
  logic push;
  logic fire;

  assign flush_now = flush_valid && flush_backend;
  assign push      = enq_valid && enq_ready && !flush_now;
  assign fire      = dlv_valid[0] && dlv_ready;

  // The check stage fills the lanes from lane 0
  logic mask_ok;

  assign mask_ok = !enq_valid || (enq_mask & (enq_mask + 1'b1)) == '0;

`ifdef LVF_FORMAL

  // Two marked ops, A and B, carried in the low bits of raw. The harness
  // pushes A at most once and B at most once, and B never ahead of A, so
  // that any loss, copy or swap of two ops shows on these two.
  localparam logic [1:0] MARK_A = 2'b01;
  localparam logic [1:0] MARK_B = 2'b10;

  logic                     a_pushed;
  logic                     b_pushed;
  logic [DELIVER_LANES-1:0] a_lane;
  logic [DELIVER_LANES-1:0] b_lane;

  always_comb begin
    a_pushed = 1'b0;
    b_pushed = 1'b0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      a_pushed = a_pushed || (push && enq_mask[i] && enq_ops[i].raw[1:0] == MARK_A);
      b_pushed = b_pushed || (push && enq_mask[i] && enq_ops[i].raw[1:0] == MARK_B);
    end
    for (int j = 0; j < DELIVER_LANES; j++) begin
      a_lane[j] = fire && dlv_valid[j] && dlv_op[j].raw[1:0] == MARK_A;
      b_lane[j] = fire && dlv_valid[j] && dlv_op[j].raw[1:0] == MARK_B;
    end
  end

  // Marked ops held, from their push to their delivery or a flush
  logic a_in;
  logic b_in;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      a_in <= 1'b0;
      b_in <= 1'b0;
    end else begin
      a_in <= (a_in && a_lane == '0) || a_pushed;
      b_in <= (b_in && b_lane == '0) || b_pushed;
    end
  end

  // A before B within a bundle
  logic a_ahead_ok;

  always_comb begin
    logic a_seen;
    a_seen     = 1'b0;
    a_ahead_ok = 1'b1;
    for (int j = 0; j < DELIVER_LANES; j++) begin
      if (b_lane[j] && a_in && !a_seen) begin
        a_ahead_ok = 1'b0;
      end
      a_seen = a_seen || a_lane[j];
    end
  end

  logic a_once_ok;
  logic b_once_ok;
  logic kept_ok;

  assign a_once_ok = a_lane == '0 || (a_in && (a_lane & (a_lane - 1'b1)) == '0);
  assign b_once_ok = b_lane == '0 || (b_in && (b_lane & (b_lane - 1'b1)) == '0);
  assign kept_ok   = !(a_in || b_in) || !empty;

  assert property (@(posedge clk) !rst_n || a_once_ok);
  assert property (@(posedge clk) !rst_n || b_once_ok);
  assert property (@(posedge clk) !rst_n || a_ahead_ok);
  assert property (@(posedge clk) !rst_n || kept_ok);

  // Neighbour protocol, assumed in the proofs
  assume property (@(posedge clk) !rst_n || mask_ok);

  // Marking rules: no op carries both marks, A is pushed at most once and B
  // at most once in a trace, and B never ahead of A. The flags survive
  // reset, so that one trace holds one pair.
  logic a_done = 1'b0;
  logic b_done = 1'b0;
  logic a_seen;
  logic b_seen;
  logic marks_ok;

  always_comb begin
    a_seen   = a_done;
    b_seen   = b_done;
    marks_ok = 1'b1;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      if (enq_ops[i].raw[1:0] == 2'b11) begin
        marks_ok = 1'b0;
      end
      if (push && enq_mask[i] && enq_ops[i].raw[1:0] == MARK_A) begin
        marks_ok = marks_ok && !a_seen;
        a_seen   = 1'b1;
      end
      if (push && enq_mask[i] && enq_ops[i].raw[1:0] == MARK_B) begin
        marks_ok = marks_ok && !b_seen && a_seen;
        b_seen   = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    a_done <= a_seen;
    b_done <= b_seen;
  end

  assume property (@(posedge clk) marks_ok);

  // Lemmas that make the proof inductive: the marks held sit once each in
  // the delivery register or the live entries, A ahead of B, and the
  // pointers and count agree
  localparam int unsigned ROWS = IBUF_ENTRIES / IFU_OPS_MAX;
  localparam int unsigned LIN_W = $clog2(IBUF_ENTRIES);
  localparam int unsigned LANE_W = $clog2(DELIVER_LANES);

  typedef logic [LIN_W-1:0] lin_t;
  typedef logic [LANE_W-1:0] lane_t;

  lin_t           rd_lin;
  lin_t           wr_lin;
  lin_t           wr_expected;
  logic [LIN_W:0] wr_sum;

  assign rd_lin = lin_t'(rd_row) * lin_t'(IFU_OPS_MAX) + lin_t'(rd_bank);
  assign wr_lin = lin_t'(wr_row) * lin_t'(IFU_OPS_MAX) + lin_t'(wr_bank);
  assign wr_sum = (LIN_W + 1)'(rd_lin) + (LIN_W + 1)'(count);
  assign wr_expected = wr_sum >= (LIN_W + 1)'(IBUF_ENTRIES) ?
      lin_t'(wr_sum - (LIN_W + 1)'(IBUF_ENTRIES)) : lin_t'(wr_sum);

  // Live entries: count entries from the read pointer, going round the end
  logic [IBUF_ENTRIES-1:0] live;

  always_comb begin
    for (int e = 0; e < IBUF_ENTRIES; e++) begin
      if (count == IBUF_ENTRIES) begin
        live[e] = 1'b1;
      end else if (rd_lin <= wr_lin) begin
        live[e] = lin_t'(e) >= rd_lin && lin_t'(e) < wr_lin;
      end else begin
        live[e] = lin_t'(e) >= rd_lin || lin_t'(e) < wr_lin;
      end
    end
  end

  // Find each mark held, and whether it is held twice
  logic  a_lanes;
  logic  b_lanes;
  logic  a_entries;
  logic  b_entries;
  logic  a_twice;
  logic  b_twice;
  lane_t a_lane_at;
  lane_t b_lane_at;
  lin_t  a_entry_at;
  lin_t  b_entry_at;

  always_comb begin
    a_lanes    = 1'b0;
    b_lanes    = 1'b0;
    a_entries  = 1'b0;
    b_entries  = 1'b0;
    a_twice    = 1'b0;
    b_twice    = 1'b0;
    a_lane_at  = '0;
    b_lane_at  = '0;
    a_entry_at = '0;
    b_entry_at = '0;
    for (int j = 0; j < DELIVER_LANES; j++) begin
      if (dlv_valid_q[j] && dlv_op[j].raw[1:0] == MARK_A) begin
        a_twice   = a_twice || a_lanes;
        a_lanes   = 1'b1;
        a_lane_at = a_lane_at | lane_t'(j);
      end
      if (dlv_valid_q[j] && dlv_op[j].raw[1:0] == MARK_B) begin
        b_twice   = b_twice || b_lanes;
        b_lanes   = 1'b1;
        b_lane_at = b_lane_at | lane_t'(j);
      end
    end
    for (int e = 0; e < IBUF_ENTRIES; e++) begin
      if (live[e] && entries[e/IFU_OPS_MAX][e%IFU_OPS_MAX].raw[1:0] == MARK_A) begin
        a_twice    = a_twice || a_lanes || a_entries;
        a_entries  = 1'b1;
        a_entry_at = a_entry_at | lin_t'(e);
      end
      if (live[e] && entries[e/IFU_OPS_MAX][e%IFU_OPS_MAX].raw[1:0] == MARK_B) begin
        b_twice    = b_twice || b_lanes || b_entries;
        b_entries  = 1'b1;
        b_entry_at = b_entry_at | lin_t'(e);
      end
    end
  end

  // Distance of an entry from the read pointer
  function automatic lin_t ahead(lin_t entry, lin_t from);
    logic [LIN_W:0] gap;
    gap = (LIN_W + 1)'(entry) + (LIN_W + 1)'(IBUF_ENTRIES) - (LIN_W + 1)'(from);
    return gap >= (LIN_W + 1)'(IBUF_ENTRIES) ? lin_t'(gap - (LIN_W + 1)'(IBUF_ENTRIES)) :
        lin_t'(gap);
  endfunction

  logic held_once_ok;
  logic held_order_ok;
  logic pointers_ok;
  logic lanes_ok;
  logic done_ok;
  logic flags_ok;

  assign held_once_ok = (a_lanes || a_entries) == a_in && !a_twice &&
      (b_lanes || b_entries) == b_in && !b_twice;
  assign held_order_ok = !(a_in && b_in) || (a_lanes && b_lanes && a_lane_at < b_lane_at) ||
      (a_lanes && b_entries) ||
      (a_entries && b_entries && ahead(a_entry_at, rd_lin) < ahead(b_entry_at, rd_lin));
  assign pointers_ok = rd_row < ROWS && wr_row < ROWS && count <= IBUF_ENTRIES &&
      wr_lin == wr_expected;
  assign lanes_ok = (dlv_valid_q & (dlv_valid_q + 1'b1)) == '0;
  assign done_ok = (!a_in || a_done) && (!b_in || b_done);
  assign flags_ok = !b_done || a_done;

  assert property (@(posedge clk) !rst_n || held_once_ok);
  assert property (@(posedge clk) !rst_n || held_order_ok);
  assert property (@(posedge clk) !rst_n || pointers_ok);
  assert property (@(posedge clk) !rst_n || lanes_ok);
  assert property (@(posedge clk) !rst_n || done_ok);
  assert property (@(posedge clk) flags_ok);

`ifdef LVF_FORMAL_COVER

  // Count the cycles A waits, to show B delivered long after A
  logic [5:0] a_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !a_in) begin
      a_wait <= '0;
    end else if (a_wait != '1) begin
      a_wait <= a_wait + 6'd1;
    end
  end

  // Both marks in one bundle, the buffer full with both marks inside, a
  // flush of the marks, and B after A in a later bundle
  reach_pair_one_bundle :
  cover property (@(posedge clk) rst_n && a_lane != '0 && b_lane != '0);
  reach_full_marked :
  cover property (@(posedge clk) rst_n && !enq_ready && a_in && b_in && a_wait >= 6'd4);
  reach_flush_marked :
  cover property (@(posedge clk) rst_n && flush_now && a_in && b_in);
  reach_pair_apart :
  cover property (@(posedge clk) rst_n && b_lane != '0 && !a_in && a_lane == '0);

`endif

`else

  // Every op pushed since the last flush, in order, until it is delivered
  localparam int unsigned SHADOW = 64;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  typedef logic [SHADOW_W-1:0] shadow_idx_t;

  fe_op_t      shadow      [SHADOW];
  shadow_idx_t shadow_head;
  logic        [SHADOW_W:0] shadow_count;

  logic [$clog2(IFU_OPS_MAX+1)-1:0] push_count;
  logic [$clog2(DELIVER_LANES+1)-1:0] take_count;

  always_comb begin
    push_count = '0;
    take_count = '0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      push_count = push_count + $bits(push_count)'(push && enq_mask[i]);
    end
    for (int j = 0; j < DELIVER_LANES; j++) begin
      take_count = take_count + $bits(take_count)'(fire && dlv_valid[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      shadow_head  <= '0;
      shadow_count <= '0;
    end else begin
      shadow_head  <= shadow_head + SHADOW_W'(take_count);
      shadow_count <= shadow_count + (SHADOW_W + 1)'(push_count) -
          (SHADOW_W + 1)'(take_count);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      if (push && enq_mask[i]) begin
        shadow[shadow_head+SHADOW_W'(shadow_count)+SHADOW_W'(i)] <= enq_ops[i];
      end
    end
  end

  // Each delivered op is the next one pushed
  logic deliver_ok;

  always_comb begin
    deliver_ok = 1'b1;
    for (int j = 0; j < DELIVER_LANES; j++) begin
      if (fire && dlv_valid[j]) begin
        if ((SHADOW_W + 1)'(j) >= shadow_count ||
            dlv_op[j] != shadow[shadow_head+SHADOW_W'(j)]) begin
          deliver_ok = 1'b0;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Nothing lost, copied or reordered between flushes
  delivered_in_order :
  assert property (fire |-> deliver_ok)
  else $error("instruction buffer delivered an op other than the next one pushed");

  empty_when_drained :
  assert property (empty |-> shadow_count == '0)
  else $error("instruction buffer reports empty while it holds pushed ops");

  shadow_room :
  assert property (shadow_count <= (SHADOW_W + 1)'(IBUF_ENTRIES + DELIVER_LANES))
  else $error("instruction buffer holds more ops than it has room for");

  // Neighbour protocol
  mask_from_lane_zero :
  assert property (mask_ok)
  else $error("IFU enqueue mask does not start at lane 0");

`endif

endmodule
