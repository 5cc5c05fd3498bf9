// IFU internal definitions

package lvf_ifu_pkg;

  import lvf_pkg::*;

  localparam int unsigned PARCEL_W = 16;
  localparam int unsigned TARGET_OFFSET_W = 22;
  localparam int unsigned LANE_W = $clog2(IFU_OPS_MAX);
  localparam int unsigned LANE_COUNT_W = LANE_W + 1;
  localparam int unsigned PC_UPPER_W = VADDR_W - 6;

  // RV64GC major opcodes used by predecode and fusion
  localparam logic [6:0] OPC_LOAD = 7'b0000011;
  localparam logic [6:0] OPC_LOAD_FP = 7'b0000111;
  localparam logic [6:0] OPC_OP_IMM = 7'b0010011;
  localparam logic [6:0] OPC_AUIPC = 7'b0010111;
  localparam logic [6:0] OPC_OP_IMM_32 = 7'b0011011;
  localparam logic [6:0] OPC_STORE = 7'b0100011;
  localparam logic [6:0] OPC_STORE_FP = 7'b0100111;
  localparam logic [6:0] OPC_OP = 7'b0110011;
  localparam logic [6:0] OPC_LUI = 7'b0110111;
  localparam logic [6:0] OPC_OP_32 = 7'b0111011;
  localparam logic [6:0] OPC_BRANCH = 7'b1100011;
  localparam logic [6:0] OPC_JALR = 7'b1100111;
  localparam logic [6:0] OPC_JAL = 7'b1101111;

  typedef logic [PARCEL_W-1:0] parcel_t;
  typedef logic [PC_UPPER_W-1:0] pc_upper_t;

  // An instruction decoded as if it started at its parcel
  typedef struct packed {
    logic [31:0]                inst;
    logic                       is_rvc;
    cfi_kind_e                  cfi_kind;
    logic                       is_call;
    logic                       is_ret;
    logic [TARGET_OFFSET_W-1:0] target_offset;
    logic                       exc_valid;
    exc_cause_e                 exc_cause;
    logic                       exc_second_half;
    logic                       pair_ok;
    fusion_e                    pair_kind;
  } parcel_info_t;

  // One op placed in a lane
  typedef struct packed {
    logic [31:0] inst;
    logic [31:0] raw;
    logic        is_rvc;
    fusion_e     fusion;
    logic [31:0] inst2;
    logic [31:0] raw2;
    logic        is_rvc2;
    offset_t     offset;
    logic        exc_valid;
    exc_cause_e  exc_cause;
    logic        exc_second_half;
  } lane_op_t;

  // What the check stage needs of one parcel
  typedef struct packed {
    logic      start;
    logic      op_first;
    logic      is_rvc;
    cfi_kind_e cfi_kind;
    logic      is_call;
    logic      is_ret;
    logic      exc;
    logic      fused;
    logic      fused_jump;
  } parcel_chk_t;

  // Block state that travels with a window from F3 to F5
  typedef struct packed {
    ftq_ptr_t  ptr;
    vaddr_t    start_pc;
    pc_upper_t upper_inc;
    logic      fault_block;
    logic      global_page;
    logic      fill_ok;
  } block_info_t;

  // Return start_pc + 32 from the start PC and its upper bits plus one
  function automatic vaddr_t seq_pc(vaddr_t start_pc, pc_upper_t upper_inc);
    seq_pc = start_pc;
    seq_pc[5] = ~start_pc[5];
    if (start_pc[5]) begin
      seq_pc[VADDR_W-1:6] = upper_inc;
    end
  endfunction

  // Return whether a kill of this cycle removes the block of an entry
  function automatic logic entry_killed(ftq_ptr_t ptr, logic be_flush, logic ifu_redirect,
                                        ftq_ptr_t redirect_ptr, logic override,
                                        ftq_ptr_t override_ptr);
    return be_flush || (ifu_redirect && ftq_younger(ptr, redirect_ptr)) ||
        (override && ftq_younger(ptr, override_ptr));
  endfunction

endpackage
