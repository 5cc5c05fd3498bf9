// Instruction buffer flow checker

module lvf_ibuf_flow_checker
  import lvf_pkg::*;
(
    input logic                                          clk,
    input logic                                          rst_n,
    input logic                                          flush_valid,
    input logic                                          flush_backend,
    input logic                                          enq_valid,
    input logic                                          enq_ready,
    input logic   [                     IFU_OPS_MAX-1:0] enq_mask,
    input fe_op_t [                     IFU_OPS_MAX-1:0] enq_ops,
    input logic                                          empty,
    input logic   [                   DELIVER_LANES-1:0] dlv_valid,
    input logic                                          dlv_ready,
`ifdef LVF_FORMAL
    // Buffer state, read only by the cover points of the proof
    input logic   [$clog2(IBUF_ENTRIES/IFU_OPS_MAX)-1:0] rd_row,
    input logic   [          $clog2(IBUF_ENTRIES+1)-1:0] count,
    input logic   [                   DELIVER_LANES-1:0] dlv_valid_q,
`endif
    input fe_op_t [                   DELIVER_LANES-1:0] dlv_op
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

  // Each op carries its sequence number since the last flush in the low bits
  // of raw, so that a lost, copied or swapped op shows as a wrong number.
  // Seven bits keep the up to 56 ops held distinct.
  localparam int unsigned SEQ_W = 7;
  localparam int unsigned ROWS = IBUF_ENTRIES / IFU_OPS_MAX;

  typedef logic [SEQ_W-1:0] seq_t;

  function automatic seq_t seq_of(fe_op_t op);
    return op.raw[SEQ_W-1:0];
  endfunction

  // Numbers of the next op pushed and the next op delivered
  seq_t push_seq;
  seq_t take_seq;
  seq_t push_count;
  seq_t take_count;

  always_comb begin
    push_count = '0;
    take_count = '0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      push_count = push_count + seq_t'(push && enq_mask[i]);
    end
    for (int j = 0; j < DELIVER_LANES; j++) begin
      take_count = take_count + seq_t'(fire && dlv_valid[j]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      push_seq <= '0;
      take_seq <= '0;
    end else begin
      push_seq <= push_seq + push_count;
      take_seq <= take_seq + take_count;
    end
  end

  // Each delivered op is the next one pushed, and the buffer is empty only
  // when every op pushed has been delivered
  logic order_ok;
  logic drained_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int j = 0; j < DELIVER_LANES; j++) begin
      if (fire && dlv_valid[j] && seq_of(dlv_op[j]) != take_seq + seq_t'(j)) begin
        order_ok = 1'b0;
      end
    end
  end

  assign drained_ok = !empty || push_seq == take_seq;

  assert property (@(posedge clk) !rst_n || order_ok);
  assert property (@(posedge clk) !rst_n || drained_ok);

  // Neighbour protocol, assumed in the proofs
  assume property (@(posedge clk) !rst_n || mask_ok);

  // Numbering rule of the harness: lane i carries push_seq + i
  logic numbered_ok;

  always_comb begin
    numbered_ok = 1'b1;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      if (seq_of(enq_ops[i]) != push_seq + seq_t'(i)) begin
        numbered_ok = 1'b0;
      end
    end
  end

  assume property (@(posedge clk) numbered_ok);

`ifdef LVF_FORMAL_COVER

  logic rd_wrapped;

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      rd_wrapped <= 1'b0;
    end else if (rd_row == ROWS - 1) begin
      rd_wrapped <= 1'b1;
    end
  end

  // A full buffer, a push and a delivery together, a flush of a busy buffer,
  // and a read pointer that has gone round the end
  reach_full :
  cover property (@(posedge clk) rst_n && count == IBUF_ENTRIES && dlv_valid_q == '1);
  reach_push_and_deliver :
  cover property (@(posedge clk) rst_n && push && enq_mask == '1 && fire && dlv_valid == '1);
  reach_flush_busy :
  cover property (@(posedge clk) rst_n && flush_now && count != '0 && dlv_valid_q != '0);
  reach_wrapped :
  cover property (@(posedge clk) rst_n && rd_wrapped && rd_row == '0 && fire);

`endif

`else

  // Every op pushed since the last flush, in order, until it is delivered
  localparam int unsigned SHADOW = 64;
  localparam int unsigned SHADOW_W = $clog2(SHADOW);

  typedef logic [SHADOW_W-1:0] shadow_idx_t;

  fe_op_t                                    shadow       [SHADOW];
  shadow_idx_t                               shadow_head;
  logic        [                 SHADOW_W:0] shadow_count;

  logic        [  $clog2(IFU_OPS_MAX+1)-1:0] push_count;
  logic        [$clog2(DELIVER_LANES+1)-1:0] take_count;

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
      shadow_count <= shadow_count + (SHADOW_W + 1)'(push_count) - (SHADOW_W + 1)'(take_count);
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
