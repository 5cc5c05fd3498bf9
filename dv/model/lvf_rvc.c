// RVC expansion and fusion detection

#include "lvf_model.h"

static uint32_t bit(uint32_t value, int position) { return (value >> position) & 1; }

static uint32_t field(uint32_t value, int high, int low) {
  return (value >> low) & ((1u << (high - low + 1)) - 1);
}

static int32_t sign(uint32_t value, int bits) {
  uint32_t shift = 32 - bits;
  return (int32_t)(value << shift) >> shift;
}

// Base encodings
static uint32_t enc_r(uint32_t f7, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return (f7 << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

static uint32_t enc_i(int32_t imm, uint32_t rs1, uint32_t f3, uint32_t rd, uint32_t op) {
  return ((uint32_t)(imm & 0xFFF) << 20) | (rs1 << 15) | (f3 << 12) | (rd << 7) | op;
}

static uint32_t enc_s(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3, uint32_t op) {
  uint32_t u = (uint32_t)imm;
  return (field(u, 11, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) | (field(u, 4, 0) << 7) | op;
}

static uint32_t enc_b(int32_t imm, uint32_t rs2, uint32_t rs1, uint32_t f3) {
  uint32_t u = (uint32_t)imm;
  return (bit(u, 12) << 31) | (field(u, 10, 5) << 25) | (rs2 << 20) | (rs1 << 15) | (f3 << 12) |
         (field(u, 4, 1) << 8) | (bit(u, 11) << 7) | 0x63;
}

static uint32_t enc_j(int32_t imm, uint32_t rd) {
  uint32_t u = (uint32_t)imm;
  return (bit(u, 20) << 31) | (field(u, 10, 1) << 21) | (bit(u, 11) << 20) | (field(u, 19, 12) << 12) |
         (rd << 7) | 0x6F;
}

static uint32_t enc_u(int32_t imm, uint32_t rd, uint32_t op) {
  return ((uint32_t)imm & 0xFFFFF000u) | (rd << 7) | op;
}

enum {
  OP_LOAD = 0x03, OP_LOAD_FP = 0x07, OP_IMM = 0x13, OP_IMM_32 = 0x1B, OP_STORE = 0x23,
  OP_STORE_FP = 0x27, OP_REG = 0x33, OP_LUI = 0x37, OP_REG_32 = 0x3B, OP_JALR = 0x67,
  OP_SYSTEM = 0x73
};

// Return 1 and the 32-bit form for a legal compressed instruction
int rvc_expand(uint32_t c, uint32_t *out) {
  uint32_t quadrant = c & 3;
  uint32_t funct3 = field(c, 15, 13);
  uint32_t rd = field(c, 11, 7);
  uint32_t rs2 = field(c, 6, 2);
  uint32_t rd_short = 8 + field(c, 4, 2);
  uint32_t rs1_short = 8 + field(c, 9, 7);
  uint32_t imm6 = (bit(c, 12) << 5) | field(c, 6, 2);
  uint32_t u;

  if (quadrant == 0) {
    switch (funct3) {
      case 0:
        u = (field(c, 12, 11) << 4) | (field(c, 10, 7) << 6) | (bit(c, 6) << 2) | (bit(c, 5) << 3);
        if (u == 0) return 0;
        *out = enc_i((int32_t)u, 2, 0, rd_short, OP_IMM);
        return 1;
      case 1:
        u = (field(c, 12, 10) << 3) | (field(c, 6, 5) << 6);
        *out = enc_i((int32_t)u, rs1_short, 3, rd_short, OP_LOAD_FP);
        return 1;
      case 2:
        u = (field(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
        *out = enc_i((int32_t)u, rs1_short, 2, rd_short, OP_LOAD);
        return 1;
      case 3:
        u = (field(c, 12, 10) << 3) | (field(c, 6, 5) << 6);
        *out = enc_i((int32_t)u, rs1_short, 3, rd_short, OP_LOAD);
        return 1;
      case 5:
        u = (field(c, 12, 10) << 3) | (field(c, 6, 5) << 6);
        *out = enc_s((int32_t)u, rd_short, rs1_short, 3, OP_STORE_FP);
        return 1;
      case 6:
        u = (field(c, 12, 10) << 3) | (bit(c, 6) << 2) | (bit(c, 5) << 6);
        *out = enc_s((int32_t)u, rd_short, rs1_short, 2, OP_STORE);
        return 1;
      case 7:
        u = (field(c, 12, 10) << 3) | (field(c, 6, 5) << 6);
        *out = enc_s((int32_t)u, rd_short, rs1_short, 3, OP_STORE);
        return 1;
      default:
        return 0;
    }
  }

  if (quadrant == 1) {
    int32_t offset;
    switch (funct3) {
      case 0:
        *out = enc_i(sign(imm6, 6), rd, 0, rd, OP_IMM);
        return 1;
      case 1:
        if (rd == 0) return 0;
        *out = enc_i(sign(imm6, 6), rd, 0, rd, OP_IMM_32);
        return 1;
      case 2:
        *out = enc_i(sign(imm6, 6), 0, 0, rd, OP_IMM);
        return 1;
      case 3:
        if (rd == 2) {
          u = (bit(c, 12) << 9) | (bit(c, 6) << 4) | (bit(c, 5) << 6) | (field(c, 4, 3) << 7) |
              (bit(c, 2) << 5);
          if (u == 0) return 0;
          *out = enc_i(sign(u, 10), 2, 0, 2, OP_IMM);
          return 1;
        }
        if (imm6 == 0) return 0;
        *out = enc_u(sign(imm6 << 12, 18), rd, OP_LUI);
        return 1;
      case 4: {
        uint32_t rd_s = rs1_short;
        switch (field(c, 11, 10)) {
          case 0:
            *out = enc_i((int32_t)imm6, rd_s, 5, rd_s, OP_IMM);
            return 1;
          case 1:
            *out = enc_i((int32_t)(imm6 | 0x400), rd_s, 5, rd_s, OP_IMM);
            return 1;
          case 2:
            *out = enc_i(sign(imm6, 6), rd_s, 7, rd_s, OP_IMM);
            return 1;
          default: {
            uint32_t rs2_s = rd_short;
            uint32_t kind = field(c, 6, 5);
            if (!bit(c, 12)) {
              static const uint32_t f3[4] = {0, 4, 6, 7};
              *out = enc_r(kind == 0 ? 0x20 : 0, rs2_s, rd_s, f3[kind], rd_s, OP_REG);
              return 1;
            }
            if (kind == 0) {
              *out = enc_r(0x20, rs2_s, rd_s, 0, rd_s, OP_REG_32);
              return 1;
            }
            if (kind == 1) {
              *out = enc_r(0, rs2_s, rd_s, 0, rd_s, OP_REG_32);
              return 1;
            }
            return 0;
          }
        }
      }
      case 5:
        offset = sign((bit(c, 12) << 11) | (bit(c, 11) << 4) | (field(c, 10, 9) << 8) | (bit(c, 8) << 10) |
                          (bit(c, 7) << 6) | (bit(c, 6) << 7) | (field(c, 5, 3) << 1) | (bit(c, 2) << 5),
                      12);
        *out = enc_j(offset, 0);
        return 1;
      default:
        offset = sign((bit(c, 12) << 8) | (field(c, 11, 10) << 3) | (field(c, 6, 5) << 6) | (field(c, 4, 3) << 1) |
                          (bit(c, 2) << 5),
                      9);
        *out = enc_b(offset, 0, rs1_short, funct3 == 6 ? 0 : 1);
        return 1;
    }
  }

  if (quadrant == 2) {
    switch (funct3) {
      case 0:
        *out = enc_i((int32_t)imm6, rd, 1, rd, OP_IMM);
        return 1;
      case 1:
        u = (bit(c, 12) << 5) | (field(c, 6, 5) << 3) | (field(c, 4, 2) << 6);
        *out = enc_i((int32_t)u, 2, 3, rd, OP_LOAD_FP);
        return 1;
      case 2:
        if (rd == 0) return 0;
        u = (bit(c, 12) << 5) | (field(c, 6, 4) << 2) | (field(c, 3, 2) << 6);
        *out = enc_i((int32_t)u, 2, 2, rd, OP_LOAD);
        return 1;
      case 3:
        if (rd == 0) return 0;
        u = (bit(c, 12) << 5) | (field(c, 6, 5) << 3) | (field(c, 4, 2) << 6);
        *out = enc_i((int32_t)u, 2, 3, rd, OP_LOAD);
        return 1;
      case 4:
        if (!bit(c, 12)) {
          if (rs2 == 0) {
            if (rd == 0) return 0;
            *out = enc_i(0, rd, 0, 0, OP_JALR);
            return 1;
          }
          *out = enc_r(0, rs2, 0, 0, rd, OP_REG);
          return 1;
        }
        if (rs2 == 0) {
          if (rd == 0) {
            *out = 0x00100073;
            return 1;
          }
          *out = enc_i(0, rd, 0, 1, OP_JALR);
          return 1;
        }
        *out = enc_r(0, rs2, rd, 0, rd, OP_REG);
        return 1;
      case 5:
        u = (field(c, 12, 10) << 3) | (field(c, 9, 7) << 6);
        *out = enc_s((int32_t)u, rs2, 2, 3, OP_STORE_FP);
        return 1;
      case 6:
        u = (field(c, 12, 9) << 2) | (field(c, 8, 7) << 6);
        *out = enc_s((int32_t)u, rs2, 2, 2, OP_STORE);
        return 1;
      default:
        u = (field(c, 12, 10) << 3) | (field(c, 9, 7) << 6);
        *out = enc_s((int32_t)u, rs2, 2, 3, OP_STORE);
        return 1;
    }
  }
  return 0;
}

// Fusion kind of two adjacent expanded instructions, 0 when they do not fuse
int fusion_kind(uint32_t first, uint32_t second) {
  uint32_t op1 = first & 0x7F;
  uint32_t rd1 = field(first, 11, 7);
  uint32_t op2 = second & 0x7F;
  uint32_t rd2 = field(second, 11, 7);
  uint32_t rs1_2 = field(second, 19, 15);
  uint32_t f3_2 = field(second, 14, 12);

  if (rd1 == 0) return 0;
  if (op1 == OP_LUI && (op2 == OP_IMM || op2 == OP_IMM_32) && f3_2 == 0 && rd2 == rd1 && rs1_2 == rd1) return 1;
  if (op1 == 0x17 && op2 == OP_JALR && f3_2 == 0 && rs1_2 == rd1) return 2;
  if (op1 == OP_IMM && field(first, 14, 12) == 1 && field(first, 31, 26) == 0 && op2 == OP_IMM && f3_2 == 5 &&
      field(second, 31, 26) == 0 && rd2 == rd1 && rs1_2 == rd1 && field(first, 25, 20) == field(second, 25, 20))
    return 3;
  return 0;
}
