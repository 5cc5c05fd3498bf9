// Lavenham-FE predictor definitions

package lvf_bpu_pkg;

  import lvf_pkg::*;

  // History
  localparam int unsigned GHIST_W = 512;
  localparam int unsigned GHIST_PTR_W = 9;
  localparam int unsigned PATH_HIST_W = 16;
  localparam int unsigned FOLDED_HIST_W = 128;

  // Return stack
  localparam int unsigned RAS_DEPTH = 32;
  localparam int unsigned RAS_PTR_W = 5;

  // State before a block, stored with its FTQ entry
  typedef struct packed {
    logic [GHIST_PTR_W-1:0]   ghist_ptr;
    logic [PATH_HIST_W-1:0]   path_hist;
    logic [FOLDED_HIST_W-1:0] folded_hist;
    logic [RAS_PTR_W-1:0]     ras_ssp;
    logic [RAS_PTR_W-1:0]     ras_sctr;
    logic [RAS_PTR_W-1:0]     ras_tosr;
    logic [RAS_PTR_W-1:0]     ras_tosw;
    vaddr_t                   ras_top;
  } bpu_snapshot_t;

  // Per-block predictor state kept for training
  typedef struct packed {
    logic       nlp_hit;
    logic       ubtb_hit;
    logic [1:0] ubtb_way_valid;
    logic [4:0] ubtb_way;
    logic [1:0] ftb_way;
    logic [1:0][1:0] bim_ctr;
    logic [63:0] tage_meta;
    logic [31:0] sc_meta;
    logic [31:0] ittage_meta;
  } bpu_meta_t;

  // Restart sent by the FTQ in the cycle after a back-end or IFU redirect
  typedef struct packed {
    logic          valid;
    logic          backend;
    ftq_ptr_t      ptr;
    vaddr_t        target;
    bpu_snapshot_t snapshot;
    block_pred_t   pred;
    offset_t       cfi_offset;
    logic          cfi_valid;
    logic          cfi_taken;
    cfi_kind_e     cfi_kind;
    logic          cfi_is_call;
    logic          cfi_is_ret;
    logic          cfi_is_rvc;
    vaddr_t        cfi_pc;
  } bpu_restart_t;

endpackage
