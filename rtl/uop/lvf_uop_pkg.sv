// Micro-op cache definitions

package lvf_uop_pkg;

  import lvf_pkg::*;

  localparam int unsigned UOP_SETS = 32;
  localparam int unsigned UOP_WAYS = 8;
  localparam int unsigned UOP_LINE_OPS = 8;
  localparam int unsigned UOP_SET_W = $clog2(UOP_SETS);
  localparam int unsigned UOP_WAY_W = $clog2(UOP_WAYS);
  localparam int unsigned UOP_ROW_W = UOP_SET_W + UOP_WAY_W;
  localparam int unsigned UOP_LINES = UOP_SETS * UOP_WAYS;
  localparam int unsigned UOP_BANK_ROWS = UOP_LINES / 2;
  localparam int unsigned UOP_BANK_ROW_W = UOP_ROW_W - 1;
  localparam int unsigned UOP_BANK_WAYS = UOP_WAYS / 2;
  localparam int unsigned UOP_PLRU_W = UOP_WAYS - 1;
  localparam int unsigned UOP_INDEX_LOW = 5;
  localparam int unsigned UOP_PC_TAG_W = VADDR_W - UOP_INDEX_LOW - UOP_SET_W + 4;
  localparam int unsigned UOP_KEY_W = 8;
  localparam int unsigned UOP_TARGET_W = 22;
  localparam int unsigned UOP_COUNT_W = $clog2(UOP_LINE_OPS);

  // Translation in force for a fetch
  typedef enum logic [1:0] {
    UOP_MODE_OFF  = 2'd0,
    UOP_MODE_SV39 = 2'd1,
    UOP_MODE_SV48 = 2'd2
  } uop_mode_e;

  typedef logic [UOP_PC_TAG_W-1:0] uop_pc_tag_t;
  typedef logic [UOP_SET_W-1:0] uop_set_t;
  typedef logic [UOP_WAY_W-1:0] uop_way_t;
  typedef logic [UOP_KEY_W-1:0] uop_key_t;

  typedef struct packed {
    uop_pc_tag_t            pc;
    logic                   skip;
    logic                   line;
    uop_mode_e              mode;
    priv_e                  priv;
    block_end_t             line_start;
    block_end_t             line_end;
    logic [UOP_COUNT_W-1:0] count;
    logic                   parity;
  } uop_tag_t;

  // Predecode classes of one instruction
  typedef struct packed {
    cfi_kind_e kind;
    logic      is_call;
    logic      is_ret;
  } uop_cfi_t;

  // One op as stored in a line
  typedef struct packed {
    logic [31:0]             inst;
    logic [15:0]             raw_low;
    logic                    is_rvc;
    fusion_e                 fusion;
    logic [31:0]             inst2;
    logic [15:0]             raw2_low;
    logic                    is_rvc2;
    offset_t                 offset;
    uop_cfi_t                cfi;
    uop_cfi_t                cfi2;
    logic [UOP_TARGET_W-1:0] target_offset;
    logic                    parity;
  } uop_op_t;

  typedef uop_op_t [UOP_LINE_OPS-1:0] uop_line_t;

  localparam int unsigned UOP_TAG_BITS = $bits(uop_tag_t);
  localparam int unsigned UOP_LINE_BITS = $bits(uop_line_t);

  // Data RAM slices are whole 64-bit macro columns, so that the cut adds no macro
  localparam int unsigned UOP_DATA_SLICE_BITS = 256;
  localparam int unsigned UOP_DATA_SLICES =
      (UOP_LINE_BITS + UOP_DATA_SLICE_BITS - 1) / UOP_DATA_SLICE_BITS;

  // Context of the fetches, from the last back-end redirect
  typedef struct packed {
    uop_mode_e mode;
    priv_e     priv;
    asid_t     asid;
  } uop_ctx_t;

  // A block looked up, as it leaves U2 for U3
  typedef struct packed {
    ftq_ptr_t               ptr;
    vaddr_t                 vaddr;
    logic                   found;
    logic                   present;
    logic                   skip;
    logic                   two_lines;
    logic [UOP_COUNT_W-1:0] count0;
    logic [UOP_COUNT_W-1:0] count1;
    uop_way_t               way0;
    uop_way_t               way1;
    logic [UOP_WAYS-1:0]    tag_bad;
  } uop_block_t;

  // A block to fill, one or two lines
  typedef struct packed {
    vaddr_t                 start_pc;
    logic                   skip;
    logic                   two_lines;
    block_end_t             end0;
    block_end_t             end1;
    logic [UOP_COUNT_W-1:0] count0;
    logic [UOP_COUNT_W-1:0] count1;
    logic                   global_page;
    uop_line_t              line0;
    uop_line_t              line1;
  } uop_fill_t;

  // The index and the tag each take only part of the PC
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic uop_set_t uop_set(vaddr_t pc);
    return pc[UOP_INDEX_LOW+:UOP_SET_W];
  endfunction

  function automatic uop_pc_tag_t uop_pc_tag(vaddr_t pc);
    return {pc[VADDR_W-1:UOP_INDEX_LOW+UOP_SET_W], pc[4:1]};
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Fold the tag fields that a fill compares into the fill key
  function automatic uop_key_t uop_key(uop_pc_tag_t pc, logic skip, logic line, uop_mode_e mode,
                                       priv_e priv);
    logic     [UOP_PC_TAG_W+UOP_KEY_W-1:0] padded;
    uop_key_t                              key;
    padded = {{UOP_KEY_W{1'b0}}, pc};
    key = {skip, line, mode, priv, 2'b00};
    for (int i = 0; i < (UOP_PC_TAG_W + UOP_KEY_W - 1) / UOP_KEY_W; i++) begin
      key ^= padded[i*UOP_KEY_W+:UOP_KEY_W];
    end
    return key;
  endfunction

  function automatic logic uop_tag_parity(uop_tag_t tag);
    uop_tag_t body;
    body = tag;
    body.parity = 1'b0;
    return ^body;
  endfunction

  function automatic logic uop_op_parity(uop_op_t op);
    uop_op_t body;
    body = op;
    body.parity = 1'b0;
    return ^body;
  endfunction

  // Tell whether an IFU kill reaches a stage
  function automatic logic uop_killed(ftq_ptr_t ptr, logic all, logic some, ftq_ptr_t some_ptr);
    return all || (some && ftq_younger(ptr, some_ptr));
  endfunction

  function automatic logic [UOP_SETS-1:0] uop_set_hot(uop_set_t set);
    return UOP_SETS'(1) << set;
  endfunction

endpackage
