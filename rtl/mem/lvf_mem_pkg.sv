// Memory side definitions

package lvf_mem_pkg;

  import lvf_pkg::*;

  // Window lines
  localparam int unsigned LINES = 2;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = PADDR_W - LINE_OFFSET_W;
  localparam int unsigned PAGE_LINE_W = 12 - LINE_OFFSET_W;
  localparam int unsigned VPAGE_W = VADDR_W - 12;

  // Instruction cache
  localparam int unsigned CACHE_WAYS = 4;
  localparam int unsigned WAY_W = 2;
  localparam int unsigned CACHE_SETS = 256;
  localparam int unsigned SET_W = 8;
  localparam int unsigned BANKS = 2;
  localparam int unsigned BANK_BITS = AXI_DATA_W;
  localparam int unsigned LINE_BITS = BANKS * BANK_BITS;
  localparam int unsigned BANK_PARCELS = BANK_BITS / 16;
  localparam int unsigned PARITY_WORD_BITS = 64;
  localparam int unsigned BANK_PARITY_W = BANK_BITS / PARITY_WORD_BITS;
  localparam int unsigned TAG_W = PPN_W;
  localparam int unsigned TAG_WORD_W = TAG_W + 1;
  localparam int unsigned TAG_ROWS = CACHE_SETS / 2;
  localparam int unsigned TAG_ROW_W = SET_W - 1;
  localparam int unsigned CACHE_PLRU_W = CACHE_WAYS - 1;

  // MSHRs and request queue
  localparam int unsigned MSHRS = 4;
  localparam int unsigned MSHR_ID_W = AXI_ID_W;
  localparam int unsigned MSHR_PREFETCH_RESERVE = 2;
  localparam int unsigned PREFETCH_DISTANCE = 8;
  localparam int unsigned RQ_DEPTH = 4;
  localparam int unsigned RQ_IDX_W = 2;
  localparam int unsigned RQ_COUNT_W = 3;

  // ITLB
  localparam int unsigned ITLB_ENTRIES = 48;
  localparam int unsigned ITLB_IDX_W = 6;
  localparam int unsigned ITLB_PLRU_W = (2 ** ITLB_IDX_W) - 1;
  localparam int unsigned ITLB_PORTS = 3;
  localparam int unsigned ITLB_PREFETCH_PORT = 2;
  localparam int unsigned WALK_SLOTS = 2;
  localparam int unsigned LEVEL_BITS = 9;

  // AXI burst fields
  localparam logic [7:0] AXI_LEN_LINE = 8'd1;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;
  localparam logic [1:0] AXI_BURST_INCR = 2'd1;
  localparam logic [3:0] AXI_CACHE_WB_ALLOC = 4'b1111;

  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [PPN_W-1:0] ppn_t;
  typedef logic [VPN_W-1:0] vpn_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [MSHR_ID_W-1:0] mshr_id_t;
  typedef logic [RQ_IDX_W-1:0] rq_idx_t;

  typedef enum logic [1:0] {
    LEVEL_4K   = 2'd0,
    LEVEL_2M   = 2'd1,
    LEVEL_1G   = 2'd2,
    LEVEL_512G = 2'd3
  } page_level_e;

  typedef enum logic [1:0] {
    PTW_FAULT_NONE   = 2'd0,
    PTW_FAULT_PAGE   = 2'd1,
    PTW_FAULT_ACCESS = 2'd2
  } ptw_fault_e;

  typedef enum logic [1:0] {
    WALK_IDLE,
    WALK_REQ,
    WALK_WAIT
  } walk_state_e;

  typedef enum logic [1:0] {
    PMP_OFF   = 2'd0,
    PMP_TOR   = 2'd1,
    PMP_NA4   = 2'd2,
    PMP_NAPOT = 2'd3
  } pmp_mode_e;

  typedef enum logic [2:0] {
    MSHR_IDLE,
    MSHR_ADDR,
    MSHR_SENT,
    MSHR_DATA,
    MSHR_FILL
  } mshr_state_e;

  // ITLB lookup result for one page
  typedef struct packed {
    logic       miss;
    logic       exc_valid;
    exc_cause_e exc_cause;
    ppn_t       ppn;
    logic       global_page;
  } itlb_result_t;

  // One ITLB entry
  typedef struct packed {
    vpn_t        vpn;
    page_level_e level;
    asid_t       asid;
    logic        global_page;
    logic        sv48;
    ppn_t        ppn;
    logic        user;
    logic        exec;
  } itlb_entry_t;

  // Line identity in the MSHRs: physical tag and the virtual set
  typedef struct packed {
    ppn_t ppn;
    set_t set;
  } mshr_key_t;

  // What a demand line miss gets from the MSHRs
  typedef struct packed {
    logic     wait_valid;
    mshr_id_t wait_id;
    logic     done_error;
    logic     full;
  } mshr_grant_t;

  // A recorded walker fault for one line
  typedef struct packed {
    logic       valid;
    exc_cause_e cause;
  } line_fault_t;

  // Line wait on one MSHR
  typedef struct packed {
    logic     valid;
    mshr_id_t id;
  } line_wait_t;

  function automatic logic even_parity(logic [PARITY_WORD_BITS-1:0] word);
    return ^word;
  endfunction

endpackage
