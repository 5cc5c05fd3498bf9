// RVC expansion

module lvf_rvc_expand
  import lvf_ifu_pkg::*;
(
    input  logic [15:0] rvc,
    output logic [31:0] inst
);

  // Instruction formats
  function automatic logic [31:0] enc_i(logic [11:0] imm, logic [4:0] src1, logic [2:0] f3,
                                        logic [4:0] dest, logic [6:0] opcode);
    return {imm, src1, f3, dest, opcode};
  endfunction

  function automatic logic [31:0] enc_s(logic [11:0] imm, logic [4:0] src2, logic [4:0] src1,
                                        logic [2:0] f3, logic [6:0] opcode);
    return {imm[11:5], src2, src1, f3, imm[4:0], opcode};
  endfunction

  function automatic logic [31:0] enc_r(logic [6:0] funct7, logic [4:0] src2, logic [4:0] src1,
                                        logic [2:0] f3, logic [4:0] dest, logic [6:0] opcode);
    return {funct7, src2, src1, f3, dest, opcode};
  endfunction

  function automatic logic [31:0] enc_b(logic [12:1] imm, logic [4:0] src1, logic [2:0] f3);
    return {imm[12], imm[10:5], 5'd0, src1, f3, imm[4:1], imm[11], OPC_BRANCH};
  endfunction

  function automatic logic [31:0] enc_j(logic [20:1] imm, logic [4:0] dest);
    return {imm[20], imm[10:1], imm[11], imm[19:12], dest, OPC_JAL};
  endfunction

  // Fields
  logic [ 2:0] funct3;
  logic [ 4:0] rd;
  logic [ 4:0] rs2;
  logic [ 4:0] rd_short;
  logic [ 4:0] rs1_short;
  logic [ 4:0] rs2_short;
  logic [ 2:0] alu_sel;
  logic [11:0] imm6;
  logic [ 5:0] shamt;
  logic [ 9:0] addi4spn_imm;
  logic [ 7:0] ld_imm;
  logic [ 6:0] lw_imm;
  logic [11:0] addi16sp_imm;
  logic [19:0] lui_imm;
  logic [20:1] j_imm;
  logic [12:1] b_imm;
  logic [ 8:0] ldsp_imm;
  logic [ 7:0] lwsp_imm;
  logic [ 8:0] sdsp_imm;
  logic [ 7:0] swsp_imm;

  assign funct3 = rvc[15:13];
  assign rd = rvc[11:7];
  assign rs2 = rvc[6:2];
  assign rd_short = {2'b01, rvc[4:2]};
  assign rs1_short = {2'b01, rvc[9:7]};
  assign rs2_short = {2'b01, rvc[4:2]};
  assign alu_sel = {rvc[12], rvc[6:5]};
  assign imm6 = {{7{rvc[12]}}, rvc[6:2]};
  assign shamt = {rvc[12], rvc[6:2]};
  assign addi4spn_imm = {rvc[10:7], rvc[12:11], rvc[5], rvc[6], 2'b00};
  assign ld_imm = {rvc[6:5], rvc[12:10], 3'b000};
  assign lw_imm = {rvc[5], rvc[12:10], rvc[6], 2'b00};
  assign addi16sp_imm = {{3{rvc[12]}}, rvc[4:3], rvc[5], rvc[2], rvc[6], 4'b0000};
  assign lui_imm = {{15{rvc[12]}}, rvc[6:2]};
  assign j_imm = {{10{rvc[12]}}, rvc[8], rvc[10:9], rvc[6], rvc[7], rvc[2], rvc[11], rvc[5:3]};
  assign b_imm = {{5{rvc[12]}}, rvc[6:5], rvc[2], rvc[11:10], rvc[4:3]};
  assign ldsp_imm = {rvc[4:2], rvc[12], rvc[6:5], 3'b000};
  assign lwsp_imm = {rvc[3:2], rvc[12], rvc[6:4], 2'b00};
  assign sdsp_imm = {rvc[9:7], rvc[12:10], 3'b000};
  assign swsp_imm = {rvc[8:7], rvc[12:9], 2'b00};

  // Register-register forms of quadrant 1
  logic [6:0] alu_funct7;
  logic [2:0] alu_funct3;
  logic [6:0] alu_opcode;

  always_comb begin
    alu_funct7 = 7'b0000000;
    alu_opcode = alu_sel[2] ? OPC_OP_32 : OPC_OP;
    case (alu_sel)
      3'b000: begin
        alu_funct7 = 7'b0100000;
        alu_funct3 = 3'b000;
      end
      3'b001:  alu_funct3 = 3'b100;
      3'b010:  alu_funct3 = 3'b110;
      3'b011:  alu_funct3 = 3'b111;
      3'b100: begin
        alu_funct7 = 7'b0100000;
        alu_funct3 = 3'b000;
      end
      default: alu_funct3 = 3'b000;
    endcase
  end

  // Expand by quadrant and funct3
  logic [31:0] expanded;
  logic        illegal;

  always_comb begin
    expanded = '0;
    illegal  = 1'b0;
    case (rvc[1:0])
      2'b00: begin
        case (funct3)
          3'b000: begin
            expanded = enc_i({2'b00, addi4spn_imm}, 5'd2, 3'b000, rd_short, OPC_OP_IMM);
            illegal  = addi4spn_imm == '0;
          end
          3'b001:  expanded = enc_i({4'b0000, ld_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD_FP);
          3'b010:  expanded = enc_i({5'b00000, lw_imm}, rs1_short, 3'b010, rd_short, OPC_LOAD);
          3'b011:  expanded = enc_i({4'b0000, ld_imm}, rs1_short, 3'b011, rd_short, OPC_LOAD);
          3'b101:  expanded = enc_s({4'b0000, ld_imm}, rs2_short, rs1_short, 3'b011, OPC_STORE_FP);
          3'b110:  expanded = enc_s({5'b00000, lw_imm}, rs2_short, rs1_short, 3'b010, OPC_STORE);
          3'b111:  expanded = enc_s({4'b0000, ld_imm}, rs2_short, rs1_short, 3'b011, OPC_STORE);
          default: illegal = 1'b1;
        endcase
      end

      2'b01: begin
        case (funct3)
          3'b000:  expanded = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM);
          3'b001: begin
            expanded = enc_i(imm6, rd, 3'b000, rd, OPC_OP_IMM_32);
            illegal  = rd == '0;
          end
          3'b010:  expanded = enc_i(imm6, 5'd0, 3'b000, rd, OPC_OP_IMM);
          3'b011: begin
            if (rd == 5'd2) begin
              expanded = enc_i(addi16sp_imm, 5'd2, 3'b000, 5'd2, OPC_OP_IMM);
            end else begin
              expanded = {lui_imm, rd, OPC_LUI};
            end
            illegal = shamt == '0;
          end
          3'b100: begin
            case (rvc[11:10])
              2'b00: expanded = enc_i({6'b000000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b01: expanded = enc_i({6'b010000, shamt}, rs1_short, 3'b101, rs1_short, OPC_OP_IMM);
              2'b10: expanded = enc_i(imm6, rs1_short, 3'b111, rs1_short, OPC_OP_IMM);
              default: begin
                expanded =
                    enc_r(alu_funct7, rs2_short, rs1_short, alu_funct3, rs1_short, alu_opcode);
                illegal = alu_sel[2] && alu_sel[1];
              end
            endcase
          end
          3'b101:  expanded = enc_j(j_imm[20:1], 5'd0);
          3'b110:  expanded = enc_b(b_imm[12:1], rs1_short, 3'b000);
          default: expanded = enc_b(b_imm[12:1], rs1_short, 3'b001);
        endcase
      end

      2'b10: begin
        case (funct3)
          3'b000:  expanded = enc_i({6'b000000, shamt}, rd, 3'b001, rd, OPC_OP_IMM);
          3'b001:  expanded = enc_i({3'b000, ldsp_imm}, 5'd2, 3'b011, rd, OPC_LOAD_FP);
          3'b010: begin
            expanded = enc_i({4'b0000, lwsp_imm}, 5'd2, 3'b010, rd, OPC_LOAD);
            illegal  = rd == '0;
          end
          3'b011: begin
            expanded = enc_i({3'b000, ldsp_imm}, 5'd2, 3'b011, rd, OPC_LOAD);
            illegal  = rd == '0;
          end
          3'b100: begin
            if (!rvc[12]) begin
              if (rs2 == '0) begin
                expanded = enc_i(12'd0, rd, 3'b000, 5'd0, OPC_JALR);
                illegal  = rd == '0;
              end else begin
                expanded = enc_r(7'b0000000, rs2, 5'd0, 3'b000, rd, OPC_OP);
              end
            end else if (rs2 == '0) begin
              if (rd == '0) begin
                expanded = 32'h0010_0073;
              end else begin
                expanded = enc_i(12'd0, rd, 3'b000, 5'd1, OPC_JALR);
              end
            end else begin
              expanded = enc_r(7'b0000000, rs2, rd, 3'b000, rd, OPC_OP);
            end
          end
          3'b101:  expanded = enc_s({3'b000, sdsp_imm}, rs2, 5'd2, 3'b011, OPC_STORE_FP);
          3'b110:  expanded = enc_s({4'b0000, swsp_imm}, rs2, 5'd2, 3'b010, OPC_STORE);
          default: expanded = enc_s({3'b000, sdsp_imm}, rs2, 5'd2, 3'b011, OPC_STORE);
        endcase
      end

      default: expanded = '0;
    endcase
  end

  // Deliver a reserved encoding as its own 16 bits
  assign inst = illegal ? {16'h0000, rvc} : expanded;

endmodule
