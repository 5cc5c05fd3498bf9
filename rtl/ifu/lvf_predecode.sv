// Predecode of a fetch window

module lvf_predecode
  import lvf_pkg::*;
  import lvf_ifu_pkg::*;
(
    input  logic         [  WINDOW_BITS-1:0] data,
    input  logic         [             11:1] page_offset,
    input  logic         [              1:0] exc_valid,
    input  exc_cause_e   [              1:0] exc_cause,
    output parcel_t      [BLOCK_PARCELS-1:0] parcels,
    output parcel_info_t [BLOCK_PARCELS-1:0] info,
    output logic         [BLOCK_PARCELS-1:0] start_plain,
    output logic         [BLOCK_PARCELS-1:0] start_skip
);

  localparam int unsigned LEVELS = $clog2(BLOCK_PARCELS);
  localparam int unsigned LINE_PARCELS = LINE_BYTES / 2;
  localparam int unsigned LINE_POS_W = $clog2(LINE_PARCELS) + 1;

  // Split the window into parcels
  parcel_t [WINDOW_PARCELS-1:0] window;
  logic    [WINDOW_PARCELS-1:0] is_full;

  always_comb begin
    for (int p = 0; p < WINDOW_PARCELS; p++) begin
      window[p]  = data[p*PARCEL_W+:PARCEL_W];
      is_full[p] = window[p][1:0] == 2'b11;
    end
  end

  assign parcels = window[BLOCK_PARCELS-1:0];

  // Mark the parcels that lie in the second line of the window
  logic [WINDOW_PARCELS-1:0] in_second;
  logic                      page_cross;

  always_comb begin
    for (int p = 0; p < WINDOW_PARCELS; p++) begin
      logic [LINE_POS_W-1:0] line_pos;
      line_pos     = LINE_POS_W'(page_offset[5:1]) + LINE_POS_W'(p);
      in_second[p] = line_pos[LINE_POS_W-1];
    end
  end

  assign page_cross = &page_offset[11:6] && in_second[WINDOW_PARCELS-1];

  // Expand and classify the instruction at every parcel
  logic [BLOCK_PARCELS-1:0][31:0] expanded;

  for (genvar p = 0; p < BLOCK_PARCELS; p++) begin : g_expand
    lvf_rvc_expand u_expand (
        .rvc (window[p]),
        .inst(expanded[p])
    );
  end

  logic [BLOCK_PARCELS-1:0][31:0] inst;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      inst[p] = is_full[p] ? {window[p+1], window[p]} : expanded[p];
    end
  end

  cfi_kind_e [BLOCK_PARCELS-1:0]                      cfi_kind;
  logic      [BLOCK_PARCELS-1:0]                      is_call;
  logic      [BLOCK_PARCELS-1:0]                      is_ret;
  logic      [BLOCK_PARCELS-1:0][TARGET_OFFSET_W-1:0] target_offset;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [ 6:0] opcode;
      logic [ 2:0] funct3;
      logic [ 4:0] rd;
      logic [ 4:0] rs1;
      logic        is_branch;
      logic        is_jal;
      logic        is_jalr;
      logic        rd_link;
      logic [12:0] b_imm;
      logic [20:0] j_imm;

      opcode    = inst[p][6:0];
      funct3    = inst[p][14:12];
      rd        = inst[p][11:7];
      rs1       = inst[p][19:15];
      is_branch = opcode == OPC_BRANCH && funct3 != 3'b010 && funct3 != 3'b011;
      is_jal    = opcode == OPC_JAL;
      is_jalr   = opcode == OPC_JALR && funct3 == 3'b000;
      rd_link   = rd == 5'd1 || rd == 5'd5;
      b_imm     = {inst[p][31], inst[p][7], inst[p][30:25], inst[p][11:8], 1'b0};
      j_imm     = {inst[p][31], inst[p][19:12], inst[p][20], inst[p][30:21], 1'b0};

      if (is_branch) begin
        cfi_kind[p] = CFI_BRANCH;
      end else if (is_jal) begin
        cfi_kind[p] = CFI_JAL;
      end else if (is_jalr) begin
        cfi_kind[p] = CFI_JALR;
      end else begin
        cfi_kind[p] = CFI_NONE;
      end
      is_call[p] = (is_jal || is_jalr) && rd_link;
      is_ret[p] = is_jalr && (rs1 == 5'd1 || rs1 == 5'd5) && rd != rs1;
      target_offset[p] = (is_jal ? TARGET_OFFSET_W'($signed(j_imm)) :
                          TARGET_OFFSET_W'($signed(b_imm))) + TARGET_OFFSET_W'(2 * p);
    end
  end

  // Attribute each line's exception to the instructions with bytes in it
  logic       [BLOCK_PARCELS-1:0] op_exc;
  logic       [BLOCK_PARCELS-1:0] second_half;
  exc_cause_e [BLOCK_PARCELS-1:0] cause;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic first_fault;
      logic second_fault;
      first_fault    = exc_valid[in_second[p]];
      second_fault   = is_full[p] && exc_valid[in_second[p+1]];

      op_exc[p]      = first_fault || second_fault;
      second_half[p] = !first_fault && second_fault;
      cause[p]       = first_fault ? exc_cause[in_second[p]] : exc_cause[in_second[p+1]];
    end
  end

  // Pad past the block so the pair search needs no bounds
  localparam int unsigned PAD = BLOCK_PARCELS + 3;

  logic [PAD-1:0][31:0] inst_pad;
  logic [PAD-1:0]       exc_pad;
  logic [PAD-1:0]       full_pad;
  logic [PAD-1:0]       second_line_pad;

  always_comb begin
    inst_pad        = '0;
    exc_pad         = '1;
    full_pad        = '0;
    second_line_pad = '1;
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      inst_pad[p] = inst[p];
      exc_pad[p]  = op_exc[p];
      full_pad[p] = is_full[p];
    end
    for (int p = 0; p < WINDOW_PARCELS; p++) begin
      second_line_pad[p] = in_second[p];
    end
  end

  // Find the pairs that may fuse, for the next instruction after each parcel
  fusion_e [BLOCK_PARCELS-1:0] pair_kind;
  logic    [BLOCK_PARCELS-1:0] pair_ok;

  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      logic [ 6:0] first_opcode;
      logic [ 2:0] first_funct3;
      logic [ 4:0] first_rd;
      logic [11:0] first_imm;
      logic [31:0] second;
      logic        crosses_page;
      logic        rd_nonzero;
      logic        chain_rd;
      logic        chain_rs1;
      logic [ 4:0] next;
      logic [ 4:0] last;

      next         = is_full[p] ? 5'(p + 2) : 5'(p + 1);
      last         = full_pad[next] ? next + 5'd1 : next;
      first_opcode = inst[p][6:0];
      first_funct3 = inst[p][14:12];
      first_rd     = inst[p][11:7];
      first_imm    = inst[p][31:20];
      second       = inst_pad[next];
      crosses_page = page_cross && !in_second[p] && second_line_pad[last];
      rd_nonzero   = first_rd != 5'd0;
      chain_rd     = second[11:7] == first_rd;
      chain_rs1    = second[19:15] == first_rd;

      pair_kind[p] = FUSE_NONE;
      if (first_opcode == OPC_LUI && rd_nonzero && chain_rd && chain_rs1 &&
          (second[6:0] == OPC_OP_IMM || second[6:0] == OPC_OP_IMM_32) &&
          second[14:12] == 3'b000) begin
        pair_kind[p] = FUSE_LUI_ADDI;
      end else if (first_opcode == OPC_AUIPC && rd_nonzero && chain_rs1 &&
                   second[6:0] == OPC_JALR && second[14:12] == 3'b000) begin
        pair_kind[p] = FUSE_AUIPC_JALR;
      end else if (first_opcode == OPC_OP_IMM && first_funct3 == 3'b001 &&
                   first_imm[11:6] == 6'b000000 && rd_nonzero && chain_rd && chain_rs1 &&
                   second[6:0] == OPC_OP_IMM && second[14:12] == 3'b101 &&
                   second[31:26] == 6'b000000 && second[25:20] == first_imm[5:0]) begin
        pair_kind[p] = FUSE_SLLI_SRLI;
      end

      pair_ok[p] = next < 5'(BLOCK_PARCELS) && pair_kind[p] != FUSE_NONE && !op_exc[p] &&
          !exc_pad[next] && !crosses_page;
    end
  end

  // Collect the parcel results
  always_comb begin
    for (int p = 0; p < BLOCK_PARCELS; p++) begin
      info[p].inst            = inst[p];
      info[p].is_rvc          = !is_full[p];
      info[p].cfi_kind        = cfi_kind[p];
      info[p].is_call         = is_call[p];
      info[p].is_ret          = is_ret[p];
      info[p].target_offset   = target_offset[p];
      info[p].exc_valid       = op_exc[p];
      info[p].exc_cause       = cause[p];
      info[p].exc_second_half = second_half[p];
      info[p].pair_ok         = pair_ok[p];
      info[p].pair_kind       = pair_kind[p];
    end
  end

  // Chain instruction boundaries as a parallel prefix over parcel functions. Each parcel
  // maps "a start lands here" and "a second half lands here" to whether a start lands on
  // the next parcel, so composing them gives both chains at once.
  logic [LEVELS:0][BLOCK_PARCELS-1:0] from_start;
  logic [LEVELS:0][BLOCK_PARCELS-1:0] from_half;

  assign from_start[0] = ~is_full[BLOCK_PARCELS-1:0];
  assign from_half[0]  = '1;

  for (genvar level = 0; level < LEVELS; level++) begin : g_level
    for (genvar p = 0; p < BLOCK_PARCELS; p++) begin : g_parcel
      if (p >= (1 << level)) begin : g_join
        assign from_start[level+1][p] = from_start[level][p-(1<<level)] ?
            from_start[level][p] : from_half[level][p];
        assign from_half[level+1][p] = from_half[level][p-(1<<level)] ?
            from_start[level][p] : from_half[level][p];
      end else begin : g_pass
        assign from_start[level+1][p] = from_start[level][p];
        assign from_half[level+1][p]  = from_half[level][p];
      end
    end
  end

  always_comb begin
    start_plain[0] = 1'b1;
    start_skip[0]  = 1'b0;
    for (int p = 1; p < BLOCK_PARCELS; p++) begin
      start_plain[p] = from_start[LEVELS][p-1];
      start_skip[p]  = from_half[LEVELS][p-1];
    end
  end

endmodule
