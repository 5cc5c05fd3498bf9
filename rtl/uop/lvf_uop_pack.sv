// F5 view of a block to micro-op lines

module lvf_uop_pack
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
  import lvf_uop_pkg::*;
(
    input  vaddr_t                          start_pc,
    input  logic                            skip,
    input  logic                            global_page,
    input  lane_op_t    [  IFU_OPS_MAX-1:0] lanes,
    input  logic        [ LANE_COUNT_W-1:0] lane_count,
    input  parcel_chk_t [BLOCK_PARCELS-1:0] chk,
    input  vaddr_t      [BLOCK_PARCELS-1:0] target,
    output uop_fill_t                       fill
);

  uop_op_t    [IFU_OPS_MAX-1:0] ops;
  block_end_t [IFU_OPS_MAX-1:0] op_end;

  // Gather each lane's classes and target from the parcels it starts on
  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic                          fused;
      offset_t                       first;
      block_end_t                    second;
      offset_t                       second_index;
      logic       [UOP_TARGET_W-1:0] distance;
      fused = lanes[i].fusion != FUSE_NONE;
      first = lanes[i].offset;
      second = block_end_t'(first) + (lanes[i].is_rvc ? block_end_t'(1) : block_end_t'(2));

      ops[i] = '0;
      ops[i].inst = lanes[i].inst;
      ops[i].raw_low = lanes[i].raw[15:0];
      ops[i].is_rvc = lanes[i].is_rvc;
      ops[i].fusion = lanes[i].fusion;
      ops[i].inst2 = lanes[i].inst2;
      ops[i].raw2_low = lanes[i].raw2[15:0];
      ops[i].is_rvc2 = lanes[i].is_rvc2;
      ops[i].offset = lanes[i].offset;
      ops[i].cfi.kind = chk[first].cfi_kind;
      ops[i].cfi.is_call = chk[first].is_call;
      ops[i].cfi.is_ret = chk[first].is_ret;
      // A fused pair lies inside the block, so its second instruction starts before parcel 16
      second_index = second[OFFSET_W-1:0];
      if (fused) begin
        ops[i].cfi2.kind    = chk[second_index].cfi_kind;
        ops[i].cfi2.is_call = chk[second_index].is_call;
        ops[i].cfi2.is_ret  = chk[second_index].is_ret;
      end
      distance             = target[first][UOP_TARGET_W-1:0] - start_pc[UOP_TARGET_W-1:0];
      ops[i].target_offset = distance;

      op_end[i]            = second;
      if (fused) begin
        op_end[i] = op_end[i] + (lanes[i].is_rvc2 ? block_end_t'(1) : block_end_t'(2));
      end

      if (LANE_COUNT_W'(i) >= lane_count) ops[i] = '0;
      ops[i].parity = uop_op_parity(ops[i]);
    end
  end

  // Split into lines of eight ops
  logic              two_lines;
  logic [LANE_W-1:0] last;

  assign two_lines = lane_count > LANE_COUNT_W'(UOP_LINE_OPS);
  assign last      = LANE_W'(lane_count - LANE_COUNT_W'(1));

  always_comb begin
    fill             = '0;
    fill.start_pc    = start_pc;
    fill.skip        = skip;
    fill.two_lines   = two_lines;
    fill.global_page = global_page;
    fill.line0       = ops[UOP_LINE_OPS-1:0];
    fill.line1       = ops[IFU_OPS_MAX-1:UOP_LINE_OPS];
    fill.end0        = two_lines ? op_end[UOP_LINE_OPS-1] : op_end[last];
    fill.end1        = op_end[last];
    fill.count0      = two_lines ? UOP_COUNT_W'(UOP_LINE_OPS - 1) : last[UOP_COUNT_W-1:0];
    fill.count1      = last[UOP_COUNT_W-1:0];
  end

endmodule
