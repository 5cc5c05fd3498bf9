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
