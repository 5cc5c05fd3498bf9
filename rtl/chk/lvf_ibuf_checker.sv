// Instruction buffer checker

module lvf_ibuf_checker
  import lvf_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic                                      flush_valid,
    input logic                                      flush_backend,
    input logic                                      enq_valid,
    input logic                                      enq_ready,
    input logic   [           IFU_OPS_MAX-1:0]       enq_mask,
    input logic   [$clog2(IBUF_ENTRIES+1)-1:0]       count,
    input logic                                      dlv_hold,
    input logic   [         DELIVER_LANES-1:0]       dlv_valid_q,
    input logic   [         DELIVER_LANES-1:0]       dlv_valid,
    input logic                                      dlv_ready,
    input fe_op_t [         DELIVER_LANES-1:0]       dlv_op,
    input logic   [         DELIVER_LANES-1:0][63:0] dlv_pc
);

  localparam int unsigned COUNT_W = $clog2(IBUF_ENTRIES + 1);

  logic flush_now;
  logic [COUNT_W:0] push_count;

  assign flush_now = flush_valid && flush_backend;

  always_comb begin
    push_count = '0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      push_count = push_count + (COUNT_W + 1)'(enq_mask[i]);
    end
  end


  // Order of the delivered ops, checked across bundles until a flush
  logic                         last_valid;
  ftq_ptr_t                     last_ptr;
  offset_t                      last_offset;
  logic     [DELIVER_LANES-1:0] order_ok;

  always_comb begin
    ftq_ptr_t ptr;
    offset_t  offset;
    logic     have;
    have   = last_valid;
    ptr    = last_ptr;
    offset = last_offset;
    for (int j = 0; j < DELIVER_LANES; j++) begin
      order_ok[j] = 1'b1;
      if (dlv_valid[j]) begin
        if (have) begin
          order_ok[j] = ftq_younger(dlv_op[j].ftq_ptr, ptr) ||
              (dlv_op[j].ftq_ptr == ptr && dlv_op[j].ftq_offset > offset);
        end
        have   = 1'b1;
        ptr    = dlv_op[j].ftq_ptr;
        offset = dlv_op[j].ftq_offset;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || flush_now) begin
      last_valid <= 1'b0;
    end else if (dlv_valid[0] && dlv_ready) begin
      for (int j = 0; j < DELIVER_LANES; j++) begin
        if (dlv_valid[j]) begin
          last_valid  <= 1'b1;
          last_ptr    <= dlv_op[j].ftq_ptr;
          last_offset <= dlv_op[j].ftq_offset;
        end
      end
    end
  end

  // Occupancy
  a_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) count <= COUNT_W'(IBUF_ENTRIES));

  a_push_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_valid && enq_ready |-> (COUNT_W + 1)'(count) + push_count <= (COUNT_W + 1)'(IBUF_ENTRIES));

  a_push_from_lane_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_valid |-> (enq_mask & (enq_mask + 1'b1)) == '0);

  a_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n)
    enq_ready |-> count <= COUNT_W'(IBUF_ENTRIES - IFU_OPS_MAX));

  // Delivery port
  // The hold covers only an early released op that waits alone
  a_hold_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlv_hold && !(flush_valid && flush_backend) |->
      count == '0 && dlv_valid_q == DELIVER_LANES'(1));

  a_lanes_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) (dlv_valid & (dlv_valid + 1'b1)) == '0);

  a_hold_while_stalled :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlv_valid[0] && !dlv_ready && !flush_now |=>
      $stable(
      dlv_valid
  ) && $stable(
      dlv_op
  ) && $stable(
      dlv_pc
  ));

  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> dlv_valid == '0);

  a_flush_empties :
  assert property (@(posedge clk) disable iff (!rst_n)
    flush_now |=> dlv_valid == '0 && count == '0);

  a_delivery_order :
  assert property (@(posedge clk) disable iff (!rst_n) dlv_valid[0] && dlv_ready |-> &order_ok);

  a_pc_from_port :
  assert property (@(posedge clk) disable iff (!rst_n)
    dlv_valid[0] && !dlv_op[0].pc_from_redirect |-> dlv_pc[0] == pc_to_port(
      dlv_op[0].pc
  ));

endmodule
