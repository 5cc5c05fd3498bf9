// TAGE-SC definitions

package lvf_tage_pkg;

  import lvf_pkg::*;
  import lvf_bpu_pkg::*;

  // Tagged tables
  localparam int unsigned TAGE_TABLES = 4;
  localparam int unsigned TAGE_TABLE_W = 2;
  localparam int unsigned TAGE_ROWS = 1024;
  localparam int unsigned TAGE_INDEX_W = 10;
  localparam int unsigned TAGE_BANKS = 4;
  localparam int unsigned TAGE_BANK_W = 2;
  localparam int unsigned TAGE_BANK_ROWS = TAGE_ROWS / TAGE_BANKS;
  localparam int unsigned TAGE_ROW_W = TAGE_INDEX_W - TAGE_BANK_W;

  // Two rows per RAM word, so each bank is one 128 x 64 macro
  localparam int unsigned TAGE_WORD_ROWS = 2;
  localparam int unsigned TAGE_BANK_WORDS = TAGE_BANK_ROWS / TAGE_WORD_ROWS;
  localparam int unsigned TAGE_WORD_W = TAGE_ROW_W - 1;
  localparam int unsigned TAGE_TAG_W = 9;
  localparam int unsigned TAGE_CTR_W = 3;
  localparam int unsigned TAGE_U_W = 2;
  localparam int unsigned BR_SLOTS = 2;

  // Alternate-prediction counter
  localparam int unsigned USE_ALT_W = 4;

  // Allocation LFSR, Galois form shifting right
  localparam int unsigned LFSR_W = 16;
  localparam logic [LFSR_W-1:0] LFSR_TAPS = 16'hB400;
  localparam logic [LFSR_W-1:0] LFSR_SEED = 16'h0001;

  // Useful counters age once every 2**U_RESET_W trained packets
  localparam int unsigned U_RESET_W = 14;
  localparam int unsigned AGE_BANKS = TAGE_TABLES * TAGE_BANKS;

  // Rows of each table whose useful counters training wrote last
  localparam int unsigned U_RECENT = 8;
  localparam int unsigned U_RECENT_W = 3;

  // Statistical corrector
  localparam int unsigned SC_TABLES = 4;
  localparam int unsigned SC_ROWS = 128;
  localparam int unsigned SC_INDEX_W = 7;
  localparam int unsigned SC_CTR_W = 6;
  localparam int unsigned SC_SUM_W = 10;
  localparam int unsigned SC_THETA_W = 8;
  localparam int unsigned SC_THETA_INIT = 24;
  localparam int unsigned SC_TC_W = 7;
  localparam int signed SC_TC_LIMIT = 32;
  localparam int unsigned SC_ROW_BITS = BR_SLOTS * 2 * SC_CTR_W;

  typedef logic signed [TAGE_CTR_W-1:0] tage_ctr_t;
  typedef logic [TAGE_U_W-1:0] tage_u_t;
  typedef logic [TAGE_TAG_W-1:0] tage_tag_t;
  typedef logic [TAGE_INDEX_W-1:0] tage_index_t;
  typedef logic signed [SC_CTR_W-1:0] sc_ctr_t;
  typedef logic signed [SC_SUM_W-1:0] sc_sum_t;
  typedef logic [SC_INDEX_W-1:0] sc_index_t;
  typedef logic signed [USE_ALT_W-1:0] use_alt_t;

  // One slot of a tagged row as stored
  typedef struct packed {
    logic      valid;
    tage_tag_t tag;
    tage_ctr_t ctr;
  } tage_entry_t;

  // A row holds the entries of both slots, then their useful counters
  localparam int unsigned TAGE_ENTRY_W = $bits(tage_entry_t);
  localparam int unsigned TAGE_ENTRY_BITS = BR_SLOTS * TAGE_ENTRY_W;
  localparam int unsigned TAGE_ROW_BITS = TAGE_ENTRY_BITS + BR_SLOTS * TAGE_U_W;
  localparam int unsigned TAGE_WORD_BITS = TAGE_WORD_ROWS * TAGE_ROW_BITS;

  // Meta of one slot, kept for training
  typedef struct packed {
    tage_u_t [TAGE_TABLES-1:0] useful;
    logic                      hit;
    logic [TAGE_TABLE_W-1:0]   provider;
    tage_ctr_t                 ctr;
    logic                      alt_taken;
    logic                      tage_taken;
  } tage_slot_meta_t;

  typedef struct packed {sc_ctr_t [SC_TABLES-1:0] ctr;} sc_slot_meta_t;

  typedef tage_slot_meta_t [BR_SLOTS-1:0] tage_meta_t;
  typedef sc_slot_meta_t [BR_SLOTS-1:0] sc_meta_t;

  // Hashes and counter helpers read only some bits of their arguments.
  // verilator lint_off UNUSEDSIGNAL

  function automatic logic [TAGE_INDEX_W-1:0] tage_path_term(logic [PATH_HIST_W-1:0] path,
                                                             int unsigned table_id);
    case (table_id)
      1: return path[9:0];
      2: return path[15:6];
      3: return {path[4:0], path[15:11]};
      default: return '0;
    endcase
  endfunction

  // The index is a start term and a history term, kept apart for the lookup
  function automatic tage_index_t tage_pc_term(vaddr_t pc);
    return pc[10:1] ^ pc[20:11];
  endfunction

  function automatic tage_index_t tage_hist_term(hist_state_t hist, int unsigned table_id);
    logic [TAGE_INDEX_W-1:0] fold;
    case (table_id)
      1: fold = hist.folded_hist.t1.index;
      2: fold = hist.folded_hist.t2.index;
      3: fold = hist.folded_hist.t3.index;
      default: fold = TAGE_INDEX_W'(hist.folded_hist.t0);
    endcase
    return fold ^ tage_path_term(hist.path_hist, table_id);
  endfunction

  function automatic tage_index_t tage_index(vaddr_t pc, hist_state_t hist, int unsigned table_id);
    return tage_pc_term(pc) ^ tage_hist_term(hist, table_id);
  endfunction

  function automatic tage_tag_t tage_tag(vaddr_t pc, hist_state_t hist, int unsigned table_id);
    tage_tag_t  fold;
    tage_fold_t table_fold;
    case (table_id)
      1: table_fold = hist.folded_hist.t1;
      2: table_fold = hist.folded_hist.t2;
      default: table_fold = hist.folded_hist.t3;
    endcase
    if (table_id == 0) begin
      fold = '0;
      for (int unsigned i = 0; i < HIST_LEN_0; i++) begin
        fold[i] = hist.folded_hist.t0[HIST_LEN_0-1-i];
      end
    end else begin
      fold = table_fold.tag ^ {table_fold.alt_tag, 1'b0};
    end
    return pc[9:1] ^ pc[29:21] ^ fold;
  endfunction

  function automatic sc_index_t sc_index(vaddr_t pc, hist_state_t hist, int unsigned table_id);
    sc_index_t base;
    logic [HIST_LEN_0-1:0] recent;
    logic [FOLD_INDEX_W-1:0] long_fold;
    base = pc[7:1] ^ pc[14:8];
    recent = hist.folded_hist.t0;
    long_fold = hist.folded_hist.t1.index;
    case (table_id)
      1: return base ^ {3'b0, recent[3:0]};
      2: return base ^ recent[6:0] ^ {6'b0, recent[7]};
      3: return base ^ long_fold[6:0] ^ {4'b0, long_fold[9:7]};
      default: return base;
    endcase
  endfunction

  function automatic tage_ctr_t tage_ctr_step(tage_ctr_t ctr, logic taken);
    if (taken) return (ctr == 3'sd3) ? ctr : ctr + 3'sd1;
    return (ctr == -3'sd4) ? ctr : ctr - 3'sd1;
  endfunction

  function automatic sc_ctr_t sc_ctr_step(sc_ctr_t ctr, logic taken);
    if (taken) return (ctr == 6'sd31) ? ctr : ctr + 6'sd1;
    return (ctr == -6'sd32) ? ctr : ctr - 6'sd1;
  endfunction

  function automatic use_alt_t use_alt_step(use_alt_t ctr, logic up);
    if (up) return (ctr == 4'sd7) ? ctr : ctr + 4'sd1;
    return (ctr == -4'sd8) ? ctr : ctr - 4'sd1;
  endfunction

  function automatic logic tage_weak(tage_ctr_t ctr);
    return ctr == 3'sd0 || ctr == -3'sd1;
  endfunction

  // Sum of the four corrector counters and the provider's confidence,
  // each counter c counting as 2c + 1 and the provider's p as 8 (2p + 1)
  function automatic sc_sum_t sc_total(sc_slot_meta_t ctrs, tage_ctr_t provider_ctr);
    sc_sum_t total;
    total = sc_sum_t'(12) + {{(SC_SUM_W - TAGE_CTR_W - 4) {provider_ctr[TAGE_CTR_W-1]}}, provider_ctr,
                             4'b0};
    for (int unsigned i = 0; i < SC_TABLES; i++) begin
      total = total + {{(SC_SUM_W - SC_CTR_W - 1) {ctrs.ctr[i][SC_CTR_W-1]}}, ctrs.ctr[i], 1'b0};
    end
    return total;
  endfunction

  function automatic logic [SC_SUM_W-1:0] sc_magnitude(sc_sum_t total);
    return total[SC_SUM_W-1] ? -total : total;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

endpackage
