// Micro-op lines to the F5 view of a block

module lvf_uop_unpack
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
  import lvf_uop_pkg::*;
(
    input  vaddr_t                          start_pc,
    input  logic                            two_lines,
    input  logic        [  UOP_COUNT_W-1:0] count0,
    input  logic        [  UOP_COUNT_W-1:0] count1,
    input  uop_line_t   [              1:0] lines,
    output lane_op_t    [  IFU_OPS_MAX-1:0] lanes,
    output logic        [ LANE_COUNT_W-1:0] lane_count,
    output parcel_chk_t [BLOCK_PARCELS-1:0] chk,
    output vaddr_t      [BLOCK_PARCELS-1:0] target,
    output pc_upper_t                       upper_inc
);

  localparam int unsigned LOW_W = UOP_TARGET_W;
  localparam int unsigned HIGH_W = VADDR_W - UOP_TARGET_W;

  uop_op_t [IFU_OPS_MAX-1:0] ops;
  logic    [IFU_OPS_MAX-1:0] present;

  assign lane_count = two_lines ? LANE_COUNT_W'(UOP_LINE_OPS) + LANE_COUNT_W'(count1) +
      LANE_COUNT_W'(1) : LANE_COUNT_W'(count0) + LANE_COUNT_W'(1);

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      ops[i]     = lines[i/UOP_LINE_OPS][i%UOP_LINE_OPS];
      present[i] = LANE_COUNT_W'(i) < lane_count;
    end
  end

  // Rebuild the lanes as F4 placed them
  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic fused;
      fused            = ops[i].fusion != FUSE_NONE;
      lanes[i]         = '0;
      lanes[i].inst    = ops[i].inst;
      lanes[i].raw     = ops[i].is_rvc ? {16'h0000, ops[i].raw_low} : ops[i].inst;
      lanes[i].is_rvc  = ops[i].is_rvc;
      lanes[i].fusion  = ops[i].fusion;
      lanes[i].inst2   = fused ? ops[i].inst2 : '0;
      lanes[i].raw2    = !fused ? '0 : ops[i].is_rvc2 ? {16'h0000, ops[i].raw2_low} : ops[i].inst2;
      lanes[i].is_rvc2 = fused && ops[i].is_rvc2;
      lanes[i].offset  = ops[i].offset;
      if (!present[i]) lanes[i] = '0;
    end
  end

  // Scatter the classes of each instruction to its parcel
  always_comb begin
    chk = '0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      for (int p = 0; p < BLOCK_PARCELS; p++) begin
        logic fused;
        int   second;
        fused  = ops[i].fusion != FUSE_NONE;
        second = int'(ops[i].offset) + (ops[i].is_rvc ? 1 : 2);
        if (present[i] && int'(ops[i].offset) == p) begin
          chk[p].start      = 1'b1;
          chk[p].op_first   = 1'b1;
          chk[p].is_rvc     = ops[i].is_rvc;
          chk[p].cfi_kind   = ops[i].cfi.kind;
          chk[p].is_call    = ops[i].cfi.is_call;
          chk[p].is_ret     = ops[i].cfi.is_ret;
          chk[p].fused      = fused;
          chk[p].fused_jump = ops[i].fusion == FUSE_AUIPC_JALR;
        end
        if (present[i] && fused && second == p) begin
          chk[p].start    = 1'b1;
          chk[p].is_rvc   = ops[i].is_rvc2;
          chk[p].cfi_kind = ops[i].cfi2.kind;
          chk[p].is_call  = ops[i].cfi2.is_call;
          chk[p].is_ret   = ops[i].cfi2.is_ret;
        end
      end
    end
  end

  // Direct targets: add each lane's offset straight from the registers, then place the sums
  // by parcel. The low bits are summed and the high bits picked from the start, plus or
  // minus one.
  logic   [     HIGH_W-1:0] start_high;
  logic   [     HIGH_W-1:0] high_inc;
  logic   [     HIGH_W-1:0] high_dec;
  vaddr_t [IFU_OPS_MAX-1:0] lane_target;

  assign start_high = start_pc[VADDR_W-1:LOW_W];
  assign high_inc   = start_high + HIGH_W'(1);
  assign high_dec   = start_high - HIGH_W'(1);
  assign upper_inc  = start_pc[VADDR_W-1:6] + pc_upper_t'(1);

  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      logic [LOW_W:0] low_sum;
      logic           negative;
      low_sum = {1'b0, start_pc[LOW_W-1:0]} + {1'b0, ops[i].target_offset};
      negative = ops[i].target_offset[LOW_W-1];
      lane_target[i][LOW_W-1:0] = low_sum[LOW_W-1:0];
      if (low_sum[LOW_W] && !negative) begin
        lane_target[i][VADDR_W-1:LOW_W] = high_inc;
      end else if (!low_sum[LOW_W] && negative) begin
        lane_target[i][VADDR_W-1:LOW_W] = high_dec;
      end else begin
        lane_target[i][VADDR_W-1:LOW_W] = start_high;
      end
    end
  end

  always_comb begin
    target = '0;
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      for (int p = 0; p < BLOCK_PARCELS; p++) begin
        if (present[i] && int'(ops[i].offset) == p) begin
          target[p] = lane_target[i];
        end
      end
    end
  end

endmodule
