// Lavenham-FE shared definitions

package lvf_pkg;

  // Every unit and testbench imports this package, and no single build uses
  // all of its constants, so unused ones are not reported.
  /* verilator lint_off UNUSEDPARAM */

  // Addresses and contexts
  localparam int unsigned XLEN = 64;
  localparam int unsigned VADDR_W = 50;
  localparam int unsigned PADDR_W = 48;
  localparam int unsigned PPN_W = PADDR_W - 12;
  localparam int unsigned VPN_W = 36;
  localparam int unsigned ASID_W = 16;
  localparam int unsigned SATP_PPN_W = 44;
  localparam int unsigned PMP_ENTRIES = 16;
  localparam int unsigned PMP_ADDR_W = 54;

  // Fetch blocks
  localparam int unsigned BLOCK_PARCELS = 16;
  localparam int unsigned WINDOW_PARCELS = 17;
  localparam int unsigned WINDOW_BITS = WINDOW_PARCELS * 16;
  localparam int unsigned OFFSET_W = 4;
  localparam int unsigned END_W = 5;

  // Queue and widths of the ports
  localparam int unsigned FTQ_ENTRIES = 64;
  localparam int unsigned FTQ_IDX_W = 6;
  localparam int unsigned DELIVER_LANES = 8;
  localparam int unsigned COMMIT_LANES = 8;
  localparam int unsigned PC_READ_PORTS = 4;
  localparam int unsigned IFU_OPS_MAX = 16;
  localparam int unsigned IBUF_ENTRIES = 48;

  // Memory side
  localparam int unsigned LINE_BYTES = 64;
  localparam int unsigned AXI_DATA_W = 256;
  localparam int unsigned AXI_ID_W = 2;
  localparam int unsigned AXI_ADDR_W = PADDR_W;
  localparam int unsigned WALK_ID_W = 1;
  localparam int unsigned APB_ADDR_W = 12;

  /* verilator lint_on UNUSEDPARAM */

  typedef logic [VADDR_W-1:0] vaddr_t;
  typedef logic [PADDR_W-1:0] paddr_t;
  typedef logic [OFFSET_W-1:0] offset_t;
  typedef logic [END_W-1:0] block_end_t;
  typedef logic [ASID_W-1:0] asid_t;

  typedef struct packed {
    logic                 wrap;
    logic [FTQ_IDX_W-1:0] idx;
  } ftq_ptr_t;

  // Privilege and translation modes
  typedef enum logic [1:0] {
    PRIV_U = 2'd0,
    PRIV_S = 2'd1,
    PRIV_M = 2'd3
  } priv_e;

  typedef enum logic [3:0] {
    SATP_BARE = 4'd0,
    SATP_SV39 = 4'd8,
    SATP_SV48 = 4'd9
  } satp_mode_e;

  // Exception causes delivered with an op
  typedef enum logic [3:0] {
    EXC_INST_ACCESS = 4'd1,
    EXC_INST_PAGE   = 4'd12
  } exc_cause_e;

  // Control-flow kinds found by predecode
  typedef enum logic [1:0] {
    CFI_NONE   = 2'd0,
    CFI_BRANCH = 2'd1,
    CFI_JAL    = 2'd2,
    CFI_JALR   = 2'd3
  } cfi_kind_e;

  // Fused pairs
  typedef enum logic [1:0] {
    FUSE_NONE       = 2'd0,
    FUSE_LUI_ADDI   = 2'd1,
    FUSE_AUIPC_JALR = 2'd2,
    FUSE_SLLI_SRLI  = 2'd3
  } fusion_e;

  typedef enum logic {
    REDIRECT_MISPREDICT = 1'b0,
    REDIRECT_FLUSH      = 1'b1
  } redirect_kind_e;

  // Translation and protection context, changed only with a redirect
  typedef struct packed {
    priv_e                                  priv;
    satp_mode_e                             satp_mode;
    asid_t                                  satp_asid;
    logic [SATP_PPN_W-1:0]                  satp_ppn;
    logic [PMP_ENTRIES-1:0][7:0]            pmpcfg;
    logic [PMP_ENTRIES-1:0][PMP_ADDR_W-1:0] pmpaddr;
  } fetch_ctx_t;

  typedef struct packed {
    logic            valid;
    logic            addr_valid;
    logic            asid_valid;
    logic [XLEN-1:0] addr;
    asid_t           asid;
  } sfence_t;

  // Back-end redirect as received at the port
  typedef struct packed {
    logic            valid;
    redirect_kind_e  kind;
    ftq_ptr_t        ptr;
    offset_t         offset;
    logic [XLEN-1:0] target;
    logic            taken;
    logic            fence_i;
    sfence_t         sfence;
    fetch_ctx_t      ctx;
  } be_redirect_t;

  // One FTB branch slot, decoded
  typedef struct packed {
    logic      valid;
    offset_t   offset;
    logic      is_rvc;
    cfi_kind_e kind;
    logic      is_call;
    logic      is_ret;
    logic      always_taken;
    vaddr_t    target;
  } ftb_slot_t;

  // FTB entry as the predictors and the commit unit see it
  typedef struct packed {
    logic            valid;
    ftb_slot_t [1:0] slot;
    block_end_t      fall_through;
  } ftb_entry_t;

  // A block's prediction: taken cfi, or fall-through when none is taken
  typedef struct packed {
    vaddr_t        start_pc;
    vaddr_t        next_pc;
    logic          taken;
    offset_t       taken_offset;
    logic          taken_is_rvc;
    block_end_t    fall_through;
    logic          ftb_hit;
    logic [1:0]    slot_valid;
    offset_t [1:0] slot_offset;
  } block_pred_t;

  // Predecode results of one block, written back by the check stage
  typedef struct packed {
    logic [BLOCK_PARCELS-1:0]      op_start;
    logic [BLOCK_PARCELS-1:0]      is_rvc;
    cfi_kind_e [BLOCK_PARCELS-1:0] cfi_kind;
    logic [BLOCK_PARCELS-1:0]      is_call;
    logic [BLOCK_PARCELS-1:0]      is_ret;
    logic [BLOCK_PARCELS-1:0]      fused_jump;
    logic                          jal_valid;
    offset_t                       jal_offset;
    vaddr_t                        jal_target;
  } pd_block_t;

  // Reasons for an IFU redirect
  typedef enum logic [2:0] {
    IFU_RD_FALSE_HIT   = 3'd0,
    IFU_RD_MISSED_JAL  = 3'd1,
    IFU_RD_BAD_TARGET  = 3'd2,
    IFU_RD_MISSED_RET  = 3'd3,
    IFU_RD_CUT_END     = 3'd4,
    IFU_RD_SHORT_LINES = 3'd5
  } ifu_redirect_e;

  // One op on its way to delivery
  typedef struct packed {
    vaddr_t      pc;
    logic [31:0] inst;
    logic [31:0] raw;
    logic        is_rvc;
    fusion_e     fusion;
    logic [31:0] inst2;
    logic [31:0] raw2;
    logic        is_rvc2;
    ftq_ptr_t    ftq_ptr;
    offset_t     ftq_offset;
    logic        exc_valid;
    exc_cause_e  exc_cause;
    logic        exc_second_half;
    logic        pc_from_redirect;
  } fe_op_t;

  // Kill sent from the FTQ to the fetch side
  typedef struct packed {
    logic       valid;
    logic       backend;
    ftq_ptr_t   ptr;
    logic       refetch;
    vaddr_t     target;
    logic       target_fault;
    exc_cause_e target_cause;
  } fetch_flush_t;

  // Configuration enables from the registers
  typedef struct packed {
    logic uop_cache;
    logic prefetch;
    logic nlp;
    logic ubtb;
    logic tage;
    logic sc;
    logic ittage;
    logic ras;
    logic fusion;
    logic local_hist;
  } cfg_enable_t;

  // Events counted by the registers, one field per event in this cycle
  typedef struct packed {
    logic       icache_lookup;
    logic       icache_miss;
    logic [1:0] itlb_lookup;
    logic [1:0] itlb_miss;
    logic       walk;
    logic       prefetch;
    logic       parity_error;
  } mem_events_t;

  typedef struct packed {
    logic lookup;
    logic hit;
    logic parity_error;
  } uop_events_t;

  // Pointer helpers

  function automatic ftq_ptr_t ftq_ptr_inc(ftq_ptr_t ptr);
    ftq_ptr_t next;
    next = ptr;
    if (ptr.idx == FTQ_IDX_W'(FTQ_ENTRIES - 1)) begin
      next.idx  = '0;
      next.wrap = ~ptr.wrap;
    end else begin
      next.idx = ptr.idx + FTQ_IDX_W'(1);
    end
    return next;
  endfunction

  // Return 1 when a is strictly younger than b (enqueued after it)
  function automatic logic ftq_younger(ftq_ptr_t a, ftq_ptr_t b);
    return (a.wrap == b.wrap) ? (a.idx > b.idx) : (a.idx < b.idx);
  endfunction

  function automatic logic [FTQ_IDX_W:0] ftq_distance(ftq_ptr_t newer, ftq_ptr_t older);
    return {newer.wrap ^ older.wrap, newer.idx} - {1'b0, older.idx};
  endfunction

  // Sign-extend an internal PC to the port width
  function automatic logic [XLEN-1:0] pc_to_port(vaddr_t pc);
    return {{(XLEN - VADDR_W) {pc[VADDR_W-1]}}, pc};
  endfunction

endpackage
