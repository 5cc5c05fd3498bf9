// Fusion and lane placement

module lvf_fusion
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    input  logic                             enable,
    input  logic                             skip,
    input  parcel_t      [BLOCK_PARCELS-1:0] parcels,
    input  parcel_info_t [BLOCK_PARCELS-1:0] info,
    input  logic         [BLOCK_PARCELS-1:0] start_plain,
    input  logic         [BLOCK_PARCELS-1:0] start_skip,
    output lane_op_t     [  IFU_OPS_MAX-1:0] lanes,
    output logic         [ LANE_COUNT_W-1:0] lane_count,
    output parcel_chk_t  [BLOCK_PARCELS-1:0] chk
);

  // Pick the boundary chain
  logic [BLOCK_PARCELS-1:0] start;

  assign start = skip ? start_skip : start_plain;

  // Fuse where a fusible instruction starts, and drop the second of each pair
  logic [BLOCK_PARCELS-1:0] fuse;
  logic [BLOCK_PARCELS-1:0] second;
  logic [BLOCK_PARCELS-1:0] op_first;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      fuse[p] = enable && start[p] && info[p].pair_ok;
    end
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      second[p] = 1'b0;
      if (p >= 1) begin
        second[p] = second[p] || (fuse[p-1] && info[p-1].is_rvc);
      end
      if (p >= 2) begin
        second[p] = second[p] || (fuse[p-2] && !info[p-2].is_rvc);
      end
      op_first[p] = start[p] && !second[p];
    end
  end

  // Build the op that starts at each parcel
  localparam int unsigned PAD = BLOCK_PARCELS + 2;

  logic [PAD-1:0][31:0] inst_pad;
  logic [PAD-1:0][31:0] raw_pad;
  logic [PAD-1:0]       rvc_pad;

  always_comb begin
    inst_pad = '0;
    raw_pad  = '0;
    rvc_pad  = '0;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      inst_pad[p] = info[p].inst;
      raw_pad[p]  = info[p].is_rvc ? {16'h0000, parcels[p]} : info[p].inst;
      rvc_pad[p]  = info[p].is_rvc;
    end
  end

  lane_op_t [BLOCK_PARCELS-1:0] parcel_op;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      int unsigned next;
      next                         = info[p].is_rvc ? p + 1 : p + 2;

      parcel_op[p].inst            = info[p].inst;
      parcel_op[p].raw             = raw_pad[p];
      parcel_op[p].is_rvc          = info[p].is_rvc;
      parcel_op[p].fusion          = fuse[p] ? info[p].pair_kind : FUSE_NONE;
      parcel_op[p].inst2           = fuse[p] ? inst_pad[next] : '0;
      parcel_op[p].raw2            = fuse[p] ? raw_pad[next] : '0;
      parcel_op[p].is_rvc2         = fuse[p] && rvc_pad[next];
      parcel_op[p].offset          = offset_t'(p);
      parcel_op[p].exc_valid       = info[p].exc_valid;
      parcel_op[p].exc_cause       = info[p].exc_cause;
      parcel_op[p].exc_second_half = info[p].exc_second_half;
    end
  end

  // Number the ops in order
  logic [BLOCK_PARCELS-1:0][LANE_COUNT_W-1:0] rank;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      rank[p] = '0;
      for (int k = 0; k < p; k++) begin
        rank[p] = rank[p] + LANE_COUNT_W'(op_first[k]);
      end
    end
  end

  assign lane_count = rank[BLOCK_PARCELS-1] + LANE_COUNT_W'(op_first[BLOCK_PARCELS-1]);

  // Place each op in the lane of its rank. Lane i can only hold an op that starts between
  // parcel i and parcel 4i+1, so the other inputs are left out of its mux.
  always_comb begin
    for (int i = 0; i < IFU_OPS_MAX; i++) begin
      lanes[i] = '0;
      for (int p = i; p < BLOCK_PARCELS && p <= 4 * i + 1; p++) begin
        if (op_first[p] && rank[p] == LANE_COUNT_W'(i)) begin
          lanes[i] = lanes[i] | parcel_op[p];
        end
      end
    end
  end

  // Check-stage view
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      chk[p].start      = start[p];
      chk[p].op_first   = op_first[p];
      chk[p].is_rvc     = info[p].is_rvc;
      chk[p].cfi_kind   = info[p].cfi_kind;
      chk[p].is_call    = info[p].is_call;
      chk[p].is_ret     = info[p].is_ret;
      chk[p].exc        = info[p].exc_valid;
      chk[p].fused      = fuse[p];
      chk[p].fused_jump = fuse[p] && info[p].pair_kind == FUSE_AUIPC_JALR;
    end
  end

endmodule
