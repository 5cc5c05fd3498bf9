// TAGE-SC testbench stimulus

package lvf_tage_tb_pkg;

  import lvf_pkg::*;
  import lvf_tb_common_pkg::*;
  import lvf_bpu_pkg::*;

  localparam int unsigned MAX_TAP = 140;

  // Offset of the random streams
  localparam longint unsigned RNG_OFFSET = 64'h6A09_E667_F3BC_C909;

  // ---------------------------------------------------------------------------
  // Global and path history, folded by definition
  // ---------------------------------------------------------------------------

  class tb_history;
    bit          [    GHIST_W-1:0] bits;  // bit 0 is the youngest
    int unsigned                   count;
    logic        [PATH_HIST_W-1:0] path;

    function new();
      bits  = '0;
      count = 0;
      path  = '0;
    endfunction

    function tb_history copy();
      tb_history other;
      other       = new();
      other.bits  = bits;
      other.count = count;
      other.path  = path;
      return other;
    endfunction

    function void push(bit value);
      bits = {bits[GHIST_W-2:0], value};
      count++;
    endfunction

    function void flip_youngest();
      bits[0] = !bits[0];
    endfunction

    function void take_path(vaddr_t pc, offset_t offset);
      path = {path[PATH_HIST_W-2:0], 1'b0} ^ pc[PATH_HIST_W:1] ^ PATH_HIST_W'(offset);
    endfunction

    // XOR of the last len bits into width bits
    function logic [FOLD_MAX_W-1:0] fold(int unsigned len, int unsigned width);
      logic [FOLD_MAX_W-1:0] value;
      value = '0;
      for (int unsigned i = 0; i < len; i++) value[i%width] ^= bits[i];
      return value;
    endfunction

    function tage_fold_t table_fold(int unsigned len);
      tage_fold_t value;
      value.index   = FOLD_INDEX_W'(fold(len, FOLD_INDEX_W));
      value.tag     = FOLD_TAG_W'(fold(len, FOLD_TAG_W));
      value.alt_tag = FOLD_ALT_TAG_W'(fold(len, FOLD_ALT_TAG_W));
      return value;
    endfunction

    function hist_state_t state();
      hist_state_t value;
      value.ghist_ptr      = GHIST_PTR_W'(count);
      value.path_hist      = path;
      value.folded_hist.t0 = bits[HIST_LEN_0-1:0];
      value.folded_hist.t1 = table_fold(HIST_LEN_1);
      value.folded_hist.t2 = table_fold(HIST_LEN_2);
      value.folded_hist.t3 = table_fold(HIST_LEN_3);
      return value;
    endfunction
  endclass

  // ---------------------------------------------------------------------------
  // Programs: blocks of up to two branch slots with outcome patterns
  // ---------------------------------------------------------------------------

  typedef enum int {
    PAT_ALWAYS,
    PAT_NEVER,
    PAT_PERIODIC,
    PAT_CORRELATED,
    PAT_BIASED,
    PAT_RANDOM,
    PAT_LOOP
  } pattern_e;

  typedef struct {
    pattern_e    kind;
    int unsigned period;
    bit [15:0]   pattern;
    int unsigned position;
    int unsigned tap_a;
    int unsigned tap_b;
    bit          invert;
    int unsigned percent;
  } branch_t;

  // Slot kinds of a site
  typedef enum int {
    SITE_TWO_BRANCHES,
    SITE_BRANCH_FIRST,
    SITE_BRANCH_SECOND,
    SITE_BRANCH_JUMP,
    SITE_JUMP
  } site_e;

  typedef struct {
    vaddr_t      pc;
    site_e       kind;
    offset_t     offset[2];
    branch_t     branch[2];
    int unsigned next_taken[2];
    int unsigned next_fall;
  } site_t;

  // Weights of the outcome patterns, in parts
  typedef struct {
    int unsigned always_weight;
    int unsigned never_weight;
    int unsigned periodic_weight;
    int unsigned correlated_weight;
    int unsigned biased_weight;
    int unsigned random_weight;
    int unsigned loop_weight;
    int unsigned max_period;
    int unsigned min_trips;
    int unsigned max_trips;
    int unsigned max_tap;
    int unsigned bias_low;
    int unsigned bias_high;
  } mix_t;

  // A block as looked up and, on the real path, trained
  typedef struct {
    int unsigned     id;
    bit              real_path;
    bit              probe;
    longint unsigned seq;
    int unsigned     site;
    vaddr_t          pc;
    hist_state_t     hist;
    logic [1:0]      br_valid;
    logic [1:0]      br_taken;
    logic [1:0]      base;
    bit              base_fixed;
    longint unsigned lookup_cycle;
    logic [31:0]     tage_meta;
    logic [47:0]     sc_meta;
  } block_t;

  class tb_program;
    site_t       sites          [$];
    tb_rng       rng;
    int unsigned group_first;
    int unsigned group_size;

    // Chance of an unpredictable jump to another site of the group, so that
    // the path never locks into one cycle of always-taken branches
    int unsigned escape_permille     = 20;

    function new(tb_rng source);
      rng = source;
    endfunction

    function branch_t make_branch(mix_t mix);
      branch_t     b;
      int unsigned total;
      int unsigned pick;
      total = mix.always_weight + mix.never_weight + mix.periodic_weight + mix.correlated_weight +
          mix.biased_weight + mix.random_weight + mix.loop_weight;
      pick = rng.below(total);
      b = '{default: 0, kind: PAT_ALWAYS};
      if (pick < mix.always_weight) b.kind = PAT_ALWAYS;
      else if ((pick -= mix.always_weight) < mix.never_weight) b.kind = PAT_NEVER;
      else if ((pick -= mix.never_weight) < mix.periodic_weight) b.kind = PAT_PERIODIC;
      else if ((pick -= mix.periodic_weight) < mix.correlated_weight) b.kind = PAT_CORRELATED;
      else if ((pick -= mix.correlated_weight) < mix.biased_weight) b.kind = PAT_BIASED;
      else if ((pick -= mix.biased_weight) < mix.random_weight) b.kind = PAT_RANDOM;
      else b.kind = PAT_LOOP;
      b.period = b.kind == PAT_LOOP ? rng.range(mix.min_trips, mix.max_trips) :
          rng.range(2, mix.max_period);
      b.pattern = 16'(rng.next());
      b.tap_a = rng.below(mix.max_tap);
      b.tap_b = rng.below(mix.max_tap);
      b.invert = rng.chance(50);
      b.percent = rng.range(mix.bias_low, mix.bias_high);
      if (rng.chance(50)) b.percent = 100 - b.percent;
      return b;
    endfunction

    // Add count sites at random PCs below 2^40
    function void add_sites(int unsigned count, mix_t mix, int unsigned jump_percent = 10);
      int unsigned first;
      first = sites.size();
      for (int unsigned i = 0; i < count; i++) begin
        site_t s;
        s.pc = vaddr_t'({rng.next()} & 64'h00ff_ffff_fffe);
        if (rng.chance(jump_percent)) s.kind = rng.chance(50) ? SITE_BRANCH_JUMP : SITE_JUMP;
        else s.kind = site_e'(rng.below(3));
        s.offset[0] = offset_t'(rng.below(14));
        s.offset[1] = offset_t'(rng.range(s.offset[0] + 1, 15));
        s.branch[0] = make_branch(mix);
        s.branch[1] = make_branch(mix);
        sites.push_back(s);
      end
      for (int unsigned i = first; i < sites.size(); i++) begin
        sites[i].next_taken[0] = first + rng.below(count);
        sites[i].next_taken[1] = first + rng.below(count);
        sites[i].next_fall     = first + rng.below(count);
      end
      group_first = first;
      group_size  = count;
    endfunction

    function bit slot_is_branch(int unsigned site, int unsigned slot);
      case (sites[site].kind)
        SITE_TWO_BRANCHES: return 1'b1;
        SITE_BRANCH_FIRST: return slot == 0;
        SITE_BRANCH_SECOND: return slot == 1;
        SITE_BRANCH_JUMP: return slot == 0;
        default: return 1'b0;
      endcase
    endfunction

    // Outcome of one branch on the real path, which steps its pattern
    function bit outcome(int unsigned site, int unsigned slot, tb_history hist);
      branch_t b;
      bit      value;
      b = sites[site].branch[slot];
      case (b.kind)
        PAT_ALWAYS: value = 1'b1;
        PAT_NEVER: value = 1'b0;
        PAT_PERIODIC: begin
          value = b.pattern[b.position];
          sites[site].branch[slot].position = (b.position + 1) % b.period;
        end
        PAT_CORRELATED: value = hist.bits[b.tap_a] ^ hist.bits[b.tap_b] ^ b.invert;
        PAT_BIASED: value = rng.chance(b.percent);
        PAT_LOOP: begin
          value = b.position != b.period - 1;
          sites[site].branch[slot].position = (b.position + 1) % b.period;
        end
        default: value = rng.chance(50);
      endcase
      return value;
    endfunction

    // Run one block: fill its branch fields, move the history past it, and
    // return the next site. Wrong-path blocks draw random outcomes.
    function int unsigned run(int unsigned site, tb_history hist, bit real_path, ref block_t block);
      int unsigned next;
      site_t       s;
      s = sites[site];
      block.site = site;
      block.pc = s.pc;
      block.hist = hist.state();
      block.br_valid = '0;
      block.br_taken = '0;

      // A taken slot 0 hides slot 1
      for (int unsigned k = 0; k < 2; k++) begin
        if (slot_is_branch(site, k) && !block.br_taken[0]) begin
          block.br_valid[k] = 1'b1;
          block.br_taken[k] = real_path ? outcome(site, k, hist) : rng.chance(50);
        end
      end

      // One history bit per branch up to the taken one
      for (int unsigned k = 0; k < 2; k++) if (block.br_valid[k]) hist.push(block.br_taken[k]);

      next = s.next_fall;
      if (block.br_taken[0]) begin
        hist.take_path(s.pc, s.offset[0]);
        next = s.next_taken[0];
      end else if (block.br_taken[1] || s.kind == SITE_BRANCH_JUMP || s.kind == SITE_JUMP) begin
        hist.take_path(s.pc, s.offset[1]);
        next = s.next_taken[1];
      end
      if (!real_path || rng.permille(escape_permille)) next = group_first + rng.below(group_size);
      return next;
    endfunction
  endclass

endpackage
