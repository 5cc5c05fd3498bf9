// ITTAGE definitions

package lvf_ittage_pkg;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  localparam int unsigned ITTAGE_TABLES = 3;
  localparam int unsigned ITTAGE_ENTRIES = 256;
  localparam int unsigned ITTAGE_INDEX_W = 8;
  localparam int unsigned ITTAGE_TAG_W = 9;
  localparam int unsigned ITTAGE_TARGET_W = VADDR_W - 1;
  localparam int unsigned ITTAGE_TABLE_W = 2;

  typedef logic [ITTAGE_INDEX_W-1:0] ittage_index_t;
  typedef logic [ITTAGE_TAG_W-1:0] ittage_tag_t;
  typedef logic [ITTAGE_TARGET_W-1:0] ittage_target_t;

  // One stored entry
  typedef struct packed {
    logic           valid;
    ittage_tag_t    tag;
    ctr2_t          ctr;
    ittage_target_t target;
  } ittage_entry_t;

  localparam int unsigned ITTAGE_ENTRY_W = $bits(ittage_entry_t);

  // Provider of one block, table 0 meaning none
  typedef struct packed {
    logic [ITTAGE_TABLE_W-1:0] table_id;
    ctr2_t                     ctr;
    ittage_target_t            target;
  } ittage_provider_t;

  // Kept in the meta of each block, from bit 0 up: table, counter, target, used
  typedef struct packed {
    logic                      used;
    ittage_target_t            target;
    ctr2_t                     ctr;
    logic [ITTAGE_TABLE_W-1:0] table_id;
  } ittage_meta_t;

  // The hashes read only some bits of the history.
  // verilator lint_off UNUSEDSIGNAL

  // Index of table t (0 to 2) for a block start and the history before it.
  // Table 1 has no history, so it serves as the base of full targets that the
  // FTB cannot hold, and table 2 sees the four youngest branch outcomes.
  function automatic ittage_index_t ittage_index(int unsigned t, vaddr_t pc, folded_hist_t hist,
                                                 logic [PATH_HIST_W-1:0] path);
    ittage_index_t history;
    case (t)
      0:       history = '0;
      1:       history = {hist.t0[3:0], hist.t0[3:0]};
      default: history = hist.t1.index[7:0] ^ {6'b0, hist.t1.index[9:8]} ^ path[7:0];
    endcase
    return pc[8:1] ^ pc[16:9] ^ history;
  endfunction

  function automatic ittage_tag_t ittage_tag(int unsigned t, vaddr_t pc, folded_hist_t hist);
    ittage_tag_t history;
    case (t)
      0:       history = '0;
      1:       history = {1'b0, hist.t0[3:0], hist.t0[3:0]};
      default: history = hist.t1.tag ^ {hist.t1.alt_tag, 1'b0};
    endcase
    return pc[17:9] ^ pc[26:18] ^ history;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
