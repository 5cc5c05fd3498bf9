// Memory-side testbench models

package lvf_mem_tb_pkg;

  import lvf_pkg::*;
  import lvf_tb_common_pkg::*;

  localparam int unsigned LINE_BITS = LINE_BYTES * 8;

  typedef logic [LINE_BITS-1:0] line_data_t;

  // Offset of the random streams
  localparam longint unsigned RNG_OFFSET = 64'h2545_F491_4F6C_DD1D;

  function automatic longint unsigned mix64(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hBF58_476D_1CE4_E5B9;
    value = (value ^ (value >> 27)) * 64'h94D0_49BB_1331_11EB;
    return value ^ (value >> 31);
  endfunction

  // Page table leaf of one address space, or of every space when global
  typedef struct {
    logic [SATP_PPN_W-1:0] root;
    logic                  global_map;
    int unsigned           level;
    logic [VPN_W-1:0]      vpn;
    logic [PPN_W-1:0]      ppn;
    logic                  x;
    logic                  u;
    logic [1:0]            fault;
  } leaf_t;

  typedef struct {
    logic [PPN_W-1:0] ppn;
    logic [1:0]       level;
    logic             x;
    logic             u;
    logic             g;
    logic [1:0]       fault;
  } walk_resp_t;

  // Expected result for one line of a window
  typedef struct {
    logic       exc;
    exc_cause_e cause;
    logic       fetch;
    paddr_t     paddr;
  } line_ref_t;

  function automatic logic [VPN_W-1:0] level_mask(int unsigned level);
    return ~((VPN_W'(1) << (9 * level)) - VPN_W'(1));
  endfunction

  // Memory, page tables and error map seen by the L2 and walker models

  class mem_world;
    int unsigned          salt;
    int unsigned          line_version[paddr_t];
    logic [1:0]           line_resp[paddr_t];
    int unsigned          line_error_beat[paddr_t];
    leaf_t                leaves[$];
    satp_mode_e           space_mode[logic [SATP_PPN_W-1:0]];
    asid_t                space_asid[logic [SATP_PPN_W-1:0]];

    function new(int unsigned seed);
      salt = seed;
    endfunction

    // Return the current contents of a line
    function line_data_t line_data(paddr_t line_addr);
      line_data_t data;
      int unsigned version;
      version = line_version.exists(line_addr) ? line_version[line_addr] : 0;
      for (int word = 0; word < LINE_BYTES / 8; word++) begin
        data[word*64+:64] = mix64({16'(salt), 8'(version), 40'(line_addr[PADDR_W-1:6] * 8 + word)});
      end
      return data;
    endfunction

    function void bump_line(paddr_t line_addr);
      int unsigned version;
      version = line_version.exists(line_addr) ? line_version[line_addr] : 0;
      line_version[line_addr] = version + 1;
    endfunction

    function void set_line_error(paddr_t line_addr, logic [1:0] resp, int unsigned beat);
      line_resp[line_addr] = resp;
      line_error_beat[line_addr] = beat;
    endfunction

    function bit line_has_error(paddr_t line_addr);
      return line_resp.exists(line_addr) && line_resp[line_addr] != 2'b00;
    endfunction

    function void add_space(logic [SATP_PPN_W-1:0] root, asid_t asid, satp_mode_e mode);
      space_mode[root] = mode;
      space_asid[root] = asid;
    endfunction

    function void add_leaf(logic [SATP_PPN_W-1:0] root, logic global_map, int unsigned level,
                           logic [VPN_W-1:0] vpn, logic [PPN_W-1:0] ppn, logic x, logic u,
                           logic [1:0] fault);
      leaf_t leaf;
      leaf.root       = root;
      leaf.global_map = global_map;
      leaf.level      = level;
      leaf.vpn        = vpn & level_mask(level);
      leaf.ppn        = ppn & PPN_W'(level_mask(level));
      leaf.x          = x;
      leaf.u          = u;
      leaf.fault      = fault;
      remove_leaf(root, global_map, vpn, level);
      leaves.push_back(leaf);
    endfunction

    // Remove every leaf of the space that overlaps the page
    function void remove_leaf(logic [SATP_PPN_W-1:0] root, logic global_map, logic [VPN_W-1:0] vpn,
                              int unsigned level);
      for (int index = leaves.size() - 1; index >= 0; index--) begin
        logic [VPN_W-1:0] mask;
        int unsigned wider;
        wider = (leaves[index].level > level) ? leaves[index].level : level;
        mask  = level_mask(wider);
        if ((leaves[index].global_map ? global_map : (!global_map && leaves[index].root == root))
            && ((leaves[index].vpn & mask) == (vpn & mask))) begin
          leaves.delete(index);
        end
      end
    endfunction

    function int find_leaf(logic [SATP_PPN_W-1:0] root, satp_mode_e mode, logic [VPN_W-1:0] vpn);
      logic [VPN_W-1:0] used;
      logic [VPN_W-1:0] kept;
      kept = (mode == SATP_SV39) ? VPN_W'(36'h0_07FF_FFFF) : '1;
      used = vpn & kept;
      foreach (leaves[index]) begin
        if ((leaves[index].global_map || leaves[index].root == root)
            && ((leaves[index].vpn & kept & level_mask(leaves[index].level))
                == (used & level_mask(leaves[index].level)))) begin
          return index;
        end
      end
      return -1;
    endfunction

    // Answer a walk from the tables as they are now
    function walk_resp_t walk(logic [SATP_PPN_W-1:0] root, satp_mode_e mode, logic [VPN_W-1:0] vpn);
      walk_resp_t resp;
      int index;
      resp  = '{default: '0};
      index = find_leaf(root, mode, vpn);
      if (index < 0) begin
        resp.fault = 2'd1;
        resp.ppn   = PPN_W'(mix64(longint'(vpn) ^ salt));
      end else begin
        resp.ppn   = leaves[index].ppn | (PPN_W'(mix64(longint'(vpn))) & ~PPN_W'(level_mask(leaves[index].level)));
        resp.level = 2'(leaves[index].level);
        resp.x     = leaves[index].x;
        resp.u     = leaves[index].u;
        resp.g     = leaves[index].global_map;
        resp.fault = leaves[index].fault;
      end
      return resp;
    endfunction
  endclass

  // Knobs and logs shared by the models and the testbench
  typedef struct {
    longint unsigned cycle;
    logic [AXI_ID_W-1:0] id;
    paddr_t addr;
    logic [2:0] prot;
  } ar_record_t;

  class tb_env;
    tb_rng           rng;
    mem_world        world;
    longint unsigned cycle;
    int unsigned     errors;
    int unsigned     error_limit = 20;

    int unsigned arready_percent = 70;
    int unsigned read_latency_min = 4;
    int unsigned read_latency_max = 40;
    int unsigned beat_gap_percent = 30;
    bit          stale_after_reset = 1'b0;
    ar_record_t  ar_log[$];

    int unsigned ptw_ready_percent = 70;
    int unsigned walk_latency_min = 2;
    int unsigned walk_latency_max = 30;
    int unsigned spurious_percent = 0;
    bit          walk_hold = 1'b0;
    int unsigned walk_count = 0;

    // Cover counters
    int unsigned max_reads_outstanding = 0;
    int unsigned stale_beats = 0;
    int unsigned spurious_responses = 0;
    int unsigned error_beats = 0;
    int unsigned interleaved_beats = 0;
    int unsigned reads_busy = 0;
    int unsigned walks_busy = 0;

    function new(int unsigned seed);
      rng   = new(seed, RNG_OFFSET);
      world = new(seed);
    endfunction

    function void fail(string message);
      errors++;
      $error("[%0d] %s", cycle, message);
      if (errors >= error_limit) begin
        $display("FAIL: stopping after %0d errors", errors);
        $fatal(1, "error limit");
      end
    endfunction
  endclass

  tb_env env;

  // Reference checks for one line

  function automatic logic canonical(satp_mode_e mode, priv_e priv, vaddr_t vaddr);
    if (priv == PRIV_M || mode == SATP_BARE) return vaddr[VADDR_W-1:PADDR_W] == '0;
    if (mode == SATP_SV39) return (&vaddr[VADDR_W-1:38]) || (vaddr[VADDR_W-1:38] == '0);
    return (&vaddr[VADDR_W-1:47]) || (vaddr[VADDR_W-1:47] == '0);
  endfunction

  // Return a TOR bound, which ignores pmpaddr bits 3:0 at 64-byte granularity
  function automatic logic [PMP_ADDR_W-1:0] pmp_bound(fetch_ctx_t ctx, int index);
    return ctx.pmpaddr[index] & ~PMP_ADDR_W'(15);
  endfunction

  function automatic logic pmp_allows(fetch_ctx_t ctx, paddr_t line_addr);
    logic [PMP_ADDR_W-1:0] word;
    word = PMP_ADDR_W'(line_addr >> 2);
    for (int index = 0; index < PMP_ENTRIES; index++) begin
      logic [7:0] cfg;
      logic hit;
      logic [PMP_ADDR_W-1:0] low;
      logic [PMP_ADDR_W-1:0] high;
      logic [PMP_ADDR_W-1:0] mask;
      cfg = ctx.pmpcfg[index];
      hit = 1'b0;
      unique case (cfg[4:3])
        2'd0: hit = 1'b0;
        2'd1: begin
          low  = (index == 0) ? '0 : pmp_bound(ctx, index - 1);
          high = pmp_bound(ctx, index);
          hit  = (word >= low) && (word < high);
        end
        2'd2: begin
          // NA4 with 64-byte granularity covers the 64-byte block holding it
          hit = (word & ~PMP_ADDR_W'(15)) == (ctx.pmpaddr[index] & ~PMP_ADDR_W'(15));
        end
        default: begin
          high = ctx.pmpaddr[index] | PMP_ADDR_W'(7);
          mask = '1;
          for (int bit_index = 0; bit_index < PMP_ADDR_W; bit_index++) begin
            mask[bit_index] = 1'b0;
            if (!high[bit_index]) break;
          end
          hit = (word & mask) == (high & mask);
        end
      endcase
      if (hit) begin
        if (ctx.priv == PRIV_M && !cfg[7]) return 1'b1;
        return cfg[2];
      end
    end
    return ctx.priv == PRIV_M;
  endfunction

  // Expected exception and physical address of the line holding vaddr
  function automatic line_ref_t line_ref(mem_world world, fetch_ctx_t ctx, vaddr_t vaddr);
    line_ref_t result;
    walk_resp_t walk;
    logic translate;
    result.exc   = 1'b0;
    result.cause = EXC_INST_ACCESS;
    result.fetch = 1'b0;
    result.paddr = '0;
    translate    = (ctx.priv != PRIV_M) && (ctx.satp_mode != SATP_BARE);

    if (!canonical(ctx.satp_mode, ctx.priv, vaddr)) begin
      result.exc   = 1'b1;
      result.cause = translate ? EXC_INST_PAGE : EXC_INST_ACCESS;
      return result;
    end

    if (!translate) begin
      result.paddr = paddr_t'(vaddr) & ~paddr_t'(LINE_BYTES - 1);
    end else begin
      walk = world.walk(ctx.satp_ppn, ctx.satp_mode, VPN_W'(vaddr[VADDR_W-1:12]));
      if (walk.fault == 2'd2) begin
        result.exc   = 1'b1;
        result.cause = EXC_INST_ACCESS;
        return result;
      end
      if (walk.fault != 2'd0 || !walk.x || (ctx.priv == PRIV_U && !walk.u)
          || (ctx.priv == PRIV_S && walk.u)) begin
        result.exc   = 1'b1;
        result.cause = EXC_INST_PAGE;
        return result;
      end
      result.paddr = {(walk.ppn & PPN_W'(level_mask(walk.level)))
                        | (PPN_W'(vaddr[VADDR_W-1:12]) & ~PPN_W'(level_mask(walk.level))),
                      vaddr[11:6], 6'b0};
    end

    if (!pmp_allows(ctx, result.paddr)) begin
      result.exc   = 1'b1;
      result.cause = EXC_INST_ACCESS;
      return result;
    end

    result.fetch = 1'b1;
    if (world.line_has_error(result.paddr)) begin
      result.exc   = 1'b1;
      result.cause = EXC_INST_ACCESS;
    end
    return result;
  endfunction

endpackage
