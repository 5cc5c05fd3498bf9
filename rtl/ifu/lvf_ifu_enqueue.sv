// Buffer enqueue of the check stage

module lvf_ifu_enqueue
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    // The enqueue reads the pointer, start and fault fields of the block
    /* verilator lint_off UNUSEDSIGNAL */
    input block_info_t                     block,
    /* verilator lint_on UNUSEDSIGNAL */
    input lane_op_t    [  IFU_OPS_MAX-1:0] lanes,
    input logic        [ LANE_COUNT_W-1:0] lane_count,
    input logic        [BLOCK_PARCELS-1:0] keep_parcels,
    input logic                            early_release,
    input logic                            early_sent,

    output logic   [IFU_OPS_MAX-1:0] enq_mask,
    output fe_op_t [IFU_OPS_MAX-1:0] enq_ops
);

  // Enqueue the kept ops. The buffer takes every lane and the mask only counts them, so the
  // late check result reaches nothing wide. After an early release the lanes move down by one.
  logic   [IFU_OPS_MAX-1:0] keep_mask;
  fe_op_t [IFU_OPS_MAX-1:0] lane_ops;

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      keep_mask[i] = LANE_COUNT_W'(i) < lane_count && keep_parcels[lanes[i].offset];
    end
  end

  always_comb begin
    if (early_release) begin
      enq_mask = IFU_OPS_MAX'(1);
    end else if (early_sent) begin
      enq_mask = keep_mask >> 1;
    end else begin
      enq_mask = keep_mask;
    end
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      enq_ops[i] = (early_sent && i < IFU_OPS_MAX - 1) ? lane_ops[(i+1)%IFU_OPS_MAX] : lane_ops[i];
    end
  end

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic   [5:0] low;
      fe_op_t       op;
      low = {1'b0, block.start_pc[5:1]} + 6'(lanes[i].offset);

      op.pc = block.start_pc;
      op.pc[5:1] = low[4:0];
      if (low[5]) begin
        op.pc[VADDR_W-1:6] = block.upper_inc;
      end
      op.inst             = lanes[i].inst;
      op.raw              = lanes[i].raw;
      op.is_rvc           = lanes[i].is_rvc;
      op.fusion           = lanes[i].fusion;
      op.inst2            = lanes[i].inst2;
      op.raw2             = lanes[i].raw2;
      op.is_rvc2          = lanes[i].is_rvc2;
      op.ftq_ptr          = block.ptr;
      op.ftq_offset       = lanes[i].offset;
      op.exc_valid        = lanes[i].exc_valid;
      op.exc_cause        = lanes[i].exc_cause;
      op.exc_second_half  = lanes[i].exc_second_half;
      op.pc_from_redirect = block.fault_block;
      lane_ops[i]         = op;
    end
  end

endmodule
