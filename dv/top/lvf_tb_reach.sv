// Scenario monitor

module lvf_tb_reach
  import lvf_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,

    input logic [7:0]            dlv_valid,
    input logic                  dlv_ready,
    input logic [7:0][63:0]      dlv_pc,
    input logic [7:0][6:0]       dlv_ftq_ptr,
    input logic [7:0][3:0]       dlv_ftq_offset,
    input logic [7:0][31:0]      dlv_inst,
    input logic [7:0][1:0]       dlv_fusion,
    input logic [7:0]            dlv_exc_valid,
    input logic [7:0][3:0]       dlv_exc_cause,
    input logic [7:0]            dlv_exc_second_half,

    input logic                  rd_valid,
    input logic                  rd_kind,
    input logic [6:0]            rd_ftq_ptr,
    input logic [3:0]            rd_ftq_offset,
    input logic [63:0]           rd_target,
    input logic                  rd_fence_i,
    input logic                  rd_sfence_valid,
    input logic                  rd_sfence_addr_valid,
    input logic                  rd_sfence_asid_valid,
    input logic [63:0]           rd_sfence_addr,
    input logic [15:0]           rd_sfence_asid,
    input logic [15:0]           rd_satp_asid,
    input logic [43:0]           rd_satp_ppn,

    input logic [7:0]            cm_valid,
    input logic [7:0][6:0]       cm_ftq_ptr,
    input logic [7:0][3:0]       cm_ftq_offset,

    input logic                  ptw_req_valid,
    input logic                  ptw_req_ready,
    input logic                  ptw_req_id,
    input logic [35:0]           ptw_req_vpn,
    input logic [3:0]            ptw_req_mode,
    input logic [15:0]           ptw_req_asid,
    input logic [43:0]           ptw_req_root_ppn,
    input logic                  ptw_resp_valid,
    input logic                  ptw_resp_id,
    input logic [35:0]           ptw_resp_ppn,
    input logic [1:0]            ptw_resp_fault,

    input logic                  axi_arvalid,
    input logic                  axi_arready,
    input logic [1:0]            axi_arid,
    input logic [47:0]           axi_araddr,
    input logic                  axi_rvalid,
    input logic                  axi_rready,
    input logic [1:0]            axi_rid,
    input logic                  axi_rlast
);

  typedef struct {
    bit          pending;
    bit          outstanding;
    logic [35:0] vpn;
    logic [3:0]  mode;
    logic [15:0] asid;
    logic [43:0] root;
    longint      ppn_now;
    int          fault_now;
    bit          crossed;
    bit          crossed_waiting;
    bit          stale;
  } walk_t;

  typedef struct {
    bit          busy;
    longint      addr;
    longint      accepted;
    longint      first_beat;
  } read_t;

  // Cut ends after a stale FTB fall-through, one set per block
  typedef struct {
    string       name;
    longint      block;
    longint      stale_next;
    longint      after;
    bit          stale_seen;
    int          count;
  } cut_t;

  // Blocks whose stale FTB entry ends them inside a fused pair
  typedef struct {
    string       name;
    int          fusion;
    bit          cut;
    longint      block;
    longint      pair;
    longint      second;
    longint      after;
    bit          armed;
    int          firsts;
    int          count;
  } pair_end_t;

  // Blocks whose FTB entry ends them at the jalr of a fused auipc/jalr pair. Copies of the
  // first block follow it every 64 bytes up to the end.
  typedef struct {
    string       name;
    longint      block;
    longint      pair;
    longint      after;
    longint      last;
    int          cut;
    int          uncut;
  } split_t;

  localparam logic [11:0] REG_IFU_FALSE_HITS = 12'h148;
  localparam logic [11:0] REG_IFU_CUT_ENDS = 12'h168;

  string       kind = "";
  int          verbosity = 0;
  bit          data_at_request = 0;
  longint      now = 0;

  // Delivered ops and entries, as seen at the ports
  longint      op_pc[int];
  int          op_asid[int];
  longint      op_previous_start[int];
  int          last_ptr = -1;
  longint      last_start = -1;
  longint      last_commit_pc = -1;
  int          context_asid = 0;

  // Scenario state and counts
  cut_t        cuts[$];
  pair_end_t   pair_ends[$];
  split_t      splits[$];
  int          op_fusion[int];
  bit          op_fusible[int];
  int          pair_last_ptr = -1;
  longint      pair_last_pc = -1;
  int          pair_last_offset = 0;
  int          pair_last_fusion = 0;
  bit          pair_last_fusible = 0;
  longint      sym_block = -1;
  longint      sym_branch = -1;
  longint      sym_taken = -1;
  longint      sym_after = -1;
  longint      sym_window = -1;
  longint      sym_split = -1;
  bit          last_taken = 0;
  bit          redirect_pending = 0;
  bit          pending_after_taken = 0;
  int          pending_entry = -1;
  bit          pending_not_taken = 0;
  bit          pending_skip = 0;
  int          skips_after_redirect = 0;
  int          skips_after_override = 0;
  walk_t       walks[2];
  int          walks_crossed = 0;
  int          walks_crossed_waiting = 0;
  int          crossed_answered_asid = -1;
  int          own_window_ops = 0;
  int          walks_cut = 0;
  int          walks_cut_stale = 0;
  int          window_ops_after_cut = 0;
  bit          cut_answered = 0;
  longint      fault_pcs[$];
  int          fault_ops = 0;
  int          fault_traps = 0;
  int          fault_key[int];
  int          split_by_offset[int];
  int          split_traps = 0;
  read_t       reads[4];
  prediction_t loop_prediction[int];
  bit          loop_counted[int];
  longint      sym_loop_call = -1;
  longint      sym_loop_back = -1;
  longint      sym_first_skipped = -1;
  longint      sym_second_skipped = -1;
  bit          loop_first_fell = 0;
  bit          loop_second_fell = 0;
  bit          loop_both_taken_seen = 0;
  int          loop_both_taken = 0;
  int          loop_both_fell_after = 0;
  int          loop_cut_at_pair = 0;
  int          loop_before_pair = 0;
  int          loop_passes = 0;
  int          reach_min = 1;
  int          cut_end_permille = -1;
  int          fence_redirects = 0;
  int          fence_with_reads = 0;
  int          fence_with_stale_reads = 0;

  // Resolve the symbols of the scenario once the program is loaded
  task automatic start();
    void'($value$plusargs("reach=%s", kind));
    void'($value$plusargs("verbose=%d", verbosity));
    void'($value$plusargs("axi_data_at_request=%d", data_at_request));
    void'($value$plusargs("reach_min=%d", reach_min));
    void'($value$plusargs("cut_end_permille=%d", cut_end_permille));
    case (kind)
      "", "full_second", "full_ifu", "full_stall", "loop_full", "ras_full", "ras_paths", "ras_return", "ras_fused": ;
      "stale_fall_through": begin
        string names[2] = '{"cut12", "cut17"};
        foreach (names[i]) begin
          cut_t cut;
          cut.name = names[i];
          cut.block = program_symbol("reach", {cut.name, "_block"});
          cut.stale_next = program_symbol("reach", {cut.name, "_stale_next"});
          cut.after = program_symbol("reach", {cut.name, "_after"});
          cut.stale_seen = 0;
          cut.count = 0;
          cuts.push_back(cut);
        end
      end
      "pair_end": begin
        string names[7] = '{"pair_first", "pair_second", "pair_jump", "pair_shift", "pair_rvc", "pair_jal", "pair_cut"};
        int kinds[7] = '{1, 1, 2, 3, 1, 1, 1};
        foreach (names[i]) begin
          pair_end_t pair_end;
          pair_end.name = names[i];
          pair_end.fusion = kinds[i];
          pair_end.cut = names[i] == "pair_cut";
          pair_end.block = program_symbol("reach", {names[i], "_block"});
          pair_end.pair = program_symbol("reach", {names[i], "_pair"});
          pair_end.second = program_symbol("reach", {names[i], "_second"});
          pair_end.after = program_symbol("reach", {names[i], "_after"});
          pair_end.armed = 0;
          pair_end.firsts = 0;
          pair_end.count = 0;
          pair_ends.push_back(pair_end);
        end
      end
      "spill_override": begin
        sym_block = program_symbol("reach", "override_block");
        sym_branch = program_symbol("reach", "override_branch");
        sym_taken = program_symbol("reach", "override_taken");
        sym_after = program_symbol("reach", "override_after");
      end
      "asid_walk", "sfence_walk": sym_window = program_symbol("reach", "window_va");
      "noncanonical": ;
      "split_fault": sym_split = program_symbol("reach", "split_inst");
      "fence_inflight": ;
      "pair_split": begin
        string names[2] = '{"split_call", "split_stale"};
        foreach (names[i]) begin
          split_t split;
          split.name = names[i];
          split.block = program_symbol("reach", {names[i], "_block"});
          split.pair = program_symbol("reach", {names[i], "_pair"});
          split.after = program_symbol("reach", {names[i], "_after"});
          split.last = program_symbol("reach", {names[i], "_end"}) - 64;
          split.cut = 0;
          split.uncut = 0;
          splits.push_back(split);
        end
      end
      "pair_block_end": begin
        sym_block = program_symbol("reach", "loop_block");
        sym_loop_call = program_symbol("reach", "loop_call");
        sym_loop_back = program_symbol("reach", "loop_back");
        sym_first_skipped = program_symbol("reach", "loop_first_skipped");
        sym_second_skipped = program_symbol("reach", "loop_second_skipped");
      end
      default: tb_error($sformatf("reach: unknown scenario %s", kind));
    endcase
  endtask

  // Return 1 for a lui, auipc or slli with rd not x0, which can start a fused pair
  function automatic bit first_of_pair(logic [31:0] inst);
    if (inst[11:7] == 5'd0) return 0;
    return inst[6:0] == 7'b0110111 || inst[6:0] == 7'b0010111 ||
           inst[6:0] == 7'b0010011 && inst[14:12] == 3'b001;
  endfunction

  // Return 1 when pc is not canonical in Sv39 and does not fit in 50 bits
  function automatic bit beyond_fifty_bits(logic [63:0] pc);
    return pc[63:38] != {26{pc[38]}} && pc[63:50] != {14{pc[49]}};
  endfunction

  // Count an entry from the loop's start that is predicted not taken with its
  // end at the call pair: before the pair, or past the call's start with the
  // call in the entry, once both are known
  function automatic void count_cut_at_pair(int ptr);
    int k = op_key(ptr, int'((sym_loop_call - sym_block) / 2));
    if (loop_counted.exists(ptr) || !loop_prediction.exists(ptr)) return;
    if (loop_prediction[ptr].start_pc == sym_block && !loop_prediction[ptr].taken_valid &&
        loop_prediction[ptr].next_pc == sym_loop_call) begin
      loop_counted[ptr] = 1;
      loop_before_pair++;
      return;
    end
    if (!op_pc.exists(k)) return;
    if (op_pc[k] != sym_loop_call || loop_prediction[ptr].start_pc != sym_block) return;
    if (loop_prediction[ptr].taken_valid || loop_prediction[ptr].next_pc <= sym_loop_call ||
        loop_prediction[ptr].next_pc > sym_loop_back)
      return;
    loop_counted[ptr] = 1;
    loop_cut_at_pair++;
  endfunction

  // Take the predictions the back end read this cycle
  task automatic take_predictions();
    while (prediction_reads.size() != 0) begin
      prediction_t read = prediction_reads.pop_front();
      foreach (cuts[i])
        if (read.start_pc == cuts[i].block && !read.taken_valid && read.next_pc == cuts[i].stale_next)
          cuts[i].stale_seen = 1;
      if (redirect_pending && read.start_pc == sym_block && read.ptr == pending_entry)
        pending_not_taken = !read.taken_valid;
      if (kind == "pair_block_end" && !loop_prediction.exists(read.ptr)) begin
        loop_prediction[read.ptr] = read;
        count_cut_at_pair(read.ptr);
      end
      if (kind == "pair_split" && !loop_prediction.exists(read.ptr)) loop_prediction[read.ptr] = read;
    end
  endtask

  task automatic take_delivery(int lane);
    int ptr = int'(dlv_ftq_ptr[lane]);
    int offset = int'(dlv_ftq_offset[lane]);
    longint pc = longint'(dlv_pc[lane]);
    int k = op_key(ptr, offset);
    op_pc[k] = pc;
    op_asid[k] = context_asid;
    op_fusion[k] = int'(dlv_fusion[lane]);
    op_fusible[k] = first_of_pair(dlv_inst[lane]);
    fault_key.delete(k);

    // Note the start of the entry delivered just before this one
    if (ptr != last_ptr) op_previous_start[k] = ptr == ((last_ptr + 1) & 127) ? last_start : -1;
    else op_previous_start.delete(k);

    // Forget the loop prediction kept for an earlier use of the pointer
    if (ptr != last_ptr) begin
      loop_prediction.delete(ptr);
      loop_counted.delete(ptr);
    end
    last_ptr = ptr;
    last_start = dlv_exc_valid[lane] ? -1 : pc - 2 * offset;

    case (kind)
      "pair_block_end": if (pc == sym_loop_call) count_cut_at_pair(ptr);
      "spill_override": begin
        if (redirect_pending && pending_entry < 0 && pc == sym_block && offset == 0) pending_entry = ptr;
        if (redirect_pending && pending_entry >= 0 && ptr == ((pending_entry + 1) & 127) && pc == sym_after &&
            offset == 1)
          pending_skip = 1;
      end
      "noncanonical": begin
        if (dlv_exc_valid[lane] && dlv_exc_cause[lane] == 4'd12 && beyond_fifty_bits(dlv_pc[lane])) begin
          fault_ops++;
          fault_key[k] = offset;
        end
      end
      "split_fault": begin
        if (dlv_exc_valid[lane] && dlv_exc_cause[lane] == 4'd12 && dlv_exc_second_half[lane] && pc == sym_split)
          fault_key[k] = offset;
      end
      default: ;
    endcase
  endtask

  task automatic take_commit(int lane);
    int ptr = int'(cm_ftq_ptr[lane]);
    int offset = int'(cm_ftq_offset[lane]);
    int k = op_key(ptr, offset);
    longint pc;
    if (!op_pc.exists(k)) begin
      tb_error($sformatf("reach: commit of ptr %0d offset %0d, which was never delivered", ptr, offset));
      return;
    end
    pc = op_pc[k];

    case (kind)
      "pair_end": begin
        // Judge the first entry of each block after a fence.i as the next entry commits
        if (pair_last_ptr >= 0 && ptr != pair_last_ptr) begin
          longint last_start = pair_last_pc - 2 * pair_last_offset;
          foreach (pair_ends[i]) begin
            // Refuse a pair split over two entries while fusion is on
            if (tb.ctrl_value[CTRL_FUSION] && pair_last_pc == pair_ends[i].pair && pair_last_fusible &&
                pc == pair_ends[i].second)
              tb_error($sformatf("reach: %s pair at %h split: its entry ended at the first instruction, next entry at %h",
                                 pair_ends[i].name, pair_last_pc, pc));
            if (!pair_ends[i].armed || last_start != pair_ends[i].block) continue;
            pair_ends[i].armed = 0;
            pair_ends[i].firsts++;
            if (pair_last_pc == pair_ends[i].pair && pair_last_fusion == pair_ends[i].fusion &&
                pc == pair_ends[i].after && offset == 0)
              pair_ends[i].count++;
            if (verbosity > 0)
              $display("reach: %0d %s entry ended by %h fusion %0d, next op %h offset %0d", now, pair_ends[i].name,
                       pair_last_pc, pair_last_fusion, pc, offset);
          end
        end
        pair_last_ptr = ptr;
        pair_last_pc = pc;
        pair_last_offset = offset;
        pair_last_fusion = op_fusion.exists(k) ? op_fusion[k] : 0;
        pair_last_fusible = op_fusible.exists(k) ? op_fusible[k] : 0;
      end
      "stale_fall_through": begin
        foreach (cuts[i]) begin
          if (pc == cuts[i].after && offset == 0 && cuts[i].stale_seen && op_previous_start.exists(k) &&
              op_previous_start[k] == cuts[i].block) begin
            cuts[i].count++;
            cuts[i].stale_seen = 0;
          end
        end
      end
      "spill_override": begin
        if (last_commit_pc == sym_branch) last_taken = pc == sym_taken;
        if (redirect_pending && pending_skip && pc == sym_after) begin
          skips_after_redirect++;
          if (pending_after_taken && pending_not_taken) skips_after_override++;
          redirect_pending = 0;
        end
      end
      "pair_split": begin
        // Judge an entry from the block, predicted not taken, when its fused pair commits. The
        // IFU redirect of a cut end leaves the next PC after the pair before the back end reads
        // it, so an end at the jalr there means the pair was not cut.
        foreach (splits[i]) begin
          prediction_t read;
          longint copy = pc - (splits[i].pair - splits[i].block);
          if (copy < splits[i].block || copy > splits[i].last || (copy - splits[i].block) % 64 != 0) continue;
          if (!op_fusion.exists(k) || op_fusion[k] != 2 || !loop_prediction.exists(ptr)) continue;
          read = loop_prediction[ptr];
          if (read.start_pc != copy || read.taken_valid) continue;
          if (read.next_pc == copy + (splits[i].after - splits[i].block)) begin
            splits[i].cut++;
            if (verbosity > 0)
              $display("reach: %0d %s entry at ptr %0d cut after the pair at %h", now, splits[i].name, ptr, pc);
          end else if (read.next_pc == pc + 4) begin
            splits[i].uncut++;
            tb_error($sformatf("reach: %s entry at ptr %0d is predicted not taken to %h, the jalr of the pair at %h that it delivered",
                               splits[i].name, ptr, read.next_pc, pc));
          end
        end
      end
      "pair_block_end": begin
        // Follow each pass's branches, and judge the pass when its call commits
        if (pc == sym_block) begin
          loop_first_fell = 0;
          loop_second_fell = 0;
        end
        if (pc == sym_first_skipped) loop_first_fell = 1;
        if (pc == sym_second_skipped) loop_second_fell = 1;
        if (pc == sym_loop_call) begin
          loop_passes++;
          if (!loop_first_fell && !loop_second_fell) begin
            loop_both_taken++;
            loop_both_taken_seen = 1;
          end
          if (loop_first_fell && loop_second_fell && loop_both_taken_seen) loop_both_fell_after++;
        end
      end
      "asid_walk": begin
        if (pc == sym_window && crossed_answered_asid >= 0 && op_asid[k] == crossed_answered_asid) own_window_ops++;
      end
      "sfence_walk": begin
        if (pc == sym_window && cut_answered) begin
          window_ops_after_cut++;
          cut_answered = 0;
        end
      end
      default: ;
    endcase
    last_commit_pc = pc;
  endtask

  task automatic take_redirect();
    context_asid = int'(rd_satp_asid);
    last_ptr = -1;
    case (kind)
      "pair_end": begin
        if (rd_kind && rd_fence_i) foreach (pair_ends[i]) pair_ends[i].armed = 1;
      end
      "spill_override": begin
        redirect_pending = rd_target == 64'(sym_block);
        pending_after_taken = last_taken;
        pending_entry = -1;
        pending_not_taken = 0;
        pending_skip = 0;
      end
      "asid_walk": begin
        for (int id = 0; id < 2; id++) begin
          if (!(walks[id].pending || walks[id].outstanding) || walks[id].crossed) continue;
          if (walks[id].vpn != 36'(sym_window >> 12) || rd_satp_asid == walks[id].asid ||
              rd_satp_ppn == walks[id].root)
            continue;
          walks[id].crossed = 1;
          walks[id].crossed_waiting = walks[id].pending;
          walks_crossed++;
          if (walks[id].pending) walks_crossed_waiting++;
        end
      end
      "sfence_walk": begin
        if (rd_sfence_valid) begin
          for (int id = 0; id < 2; id++) begin
            longint ppn;
            int level, fault;
            bit x, u, g;
            if (!walks[id].outstanding || walks[id].vpn != 36'(sym_window >> 12)) continue;
            if (rd_sfence_asid_valid && rd_sfence_asid != walks[id].asid) continue;
            if (rd_sfence_addr_valid && rd_sfence_addr[47:12] != walks[id].vpn) continue;

            // Keep the translation the tables give now, to compare with the answer
            walks[id].crossed = 1;
            walks_cut++;
            lvf_walk(int'(walks[id].mode), longint'(walks[id].root), longint'(walks[id].vpn), ppn, level, x, u,
                     g, fault);
            walks[id].ppn_now = ppn;
            walks[id].fault_now = fault;
          end
        end
      end
      "noncanonical": begin
        int k = op_key(int'(rd_ftq_ptr), int'(rd_ftq_offset));
        if (rd_kind && fault_key.exists(k)) begin
          bit known = 0;
          fault_traps++;
          foreach (fault_pcs[i]) if (fault_pcs[i] == op_pc[k]) known = 1;
          if (!known) fault_pcs.push_back(op_pc[k]);
        end
      end
      "split_fault": begin
        int k = op_key(int'(rd_ftq_ptr), int'(rd_ftq_offset));
        if (rd_kind && fault_key.exists(k)) begin
          split_traps++;
          if (split_by_offset.exists(fault_key[k])) split_by_offset[fault_key[k]]++;
          else split_by_offset[fault_key[k]] = 1;
        end
      end
      "fence_inflight": begin
        if (rd_fence_i) begin
          bit any = 0, stale = 0;
          fence_redirects++;
          foreach (reads[id]) begin
            longint taken_at = data_at_request ? reads[id].accepted : reads[id].first_beat;
            if (!reads[id].busy) continue;
            any = 1;
            if (verbosity > 0)
              $display("reach: %0d fence.i with read %0d of %h in flight, accepted %0d, first beat %0d, last store %0d",
                       now, id, reads[id].addr, reads[id].accepted, reads[id].first_beat,
                       lvf_line_store_cycle(reads[id].addr));
            if (taken_at >= 0 && lvf_line_store_cycle(reads[id].addr) >= taken_at) stale = 1;
          end
          if (any) fence_with_reads++;
          if (stale) fence_with_stale_reads++;
        end
      end
      default: ;
    endcase
  endtask

  // Follow walks from request to response
  task automatic take_walks();
    if (ptw_resp_valid) begin
      int id = int'(ptw_resp_id);
      if (verbosity > 0)
        $display("reach: %0d walk %0d answered, vpn %h asid %0d, outstanding %0d crossed %0d stale %0d", now, id,
                 walks[id].vpn, walks[id].asid, walks[id].outstanding, walks[id].crossed, walks[id].stale);
      if (walks[id].outstanding) begin
        bit differs = int'(ptw_resp_fault) != walks[id].fault_now ||
                      ptw_resp_fault == 0 && ptw_resp_ppn != 36'(walks[id].ppn_now);
        if (walks[id].crossed_waiting && kind == "asid_walk") crossed_answered_asid = int'(walks[id].asid);
        if (walks[id].crossed && kind == "sfence_walk" && differs) begin
          walks[id].stale = 1;
          walks_cut_stale++;
          cut_answered = 1;
        end
        walks[id].outstanding = 0;
      end
    end
    if (ptw_req_valid) begin
      int id = int'(ptw_req_id);
      if (!walks[id].pending) begin
        walks[id].crossed = 0;
        walks[id].crossed_waiting = 0;
        walks[id].stale = 0;
      end
      walks[id].pending = !ptw_req_ready;
      walks[id].vpn = ptw_req_vpn;
      walks[id].mode = ptw_req_mode;
      walks[id].asid = ptw_req_asid;
      walks[id].root = ptw_req_root_ppn;
      if (ptw_req_ready) begin
        walks[id].outstanding = 1;
        // A new walk of the window for that ASID ends the count
        if (kind == "asid_walk" && ptw_req_vpn == 36'(sym_window >> 12) &&
            int'(ptw_req_asid) == crossed_answered_asid)
          crossed_answered_asid = -1;
      end
    end
  endtask

  // Follow AXI reads from acceptance to their last beat
  task automatic take_reads_axi();
    if (axi_rvalid && axi_rready) begin
      int id = int'(axi_rid);
      if (reads[id].first_beat < 0) reads[id].first_beat = now;
      if (axi_rlast) begin
        reads[id].busy = 0;
        if (verbosity > 1) $display("reach: %0d AXI read %0d of %h done", now, id, reads[id].addr);
      end
    end
    if (axi_arvalid && axi_arready) begin
      int id = int'(axi_arid);
      reads[id].busy = 1;
      reads[id].addr = longint'(axi_araddr);
      reads[id].accepted = now;
      reads[id].first_beat = -1;
      if (verbosity > 1) $display("reach: %0d AXI read %0d of %h accepted", now, id, axi_araddr);
    end
  endtask

  always @(posedge clk) begin
    now++;
    if (!rst_n) begin
      foreach (walks[i]) begin
        walks[i].pending = 0;
        walks[i].outstanding = 0;
      end
      foreach (reads[i]) reads[i].busy = 0;
      op_pc.delete();
      op_previous_start.delete();
      op_fusion.delete();
      op_fusible.delete();
      pair_last_ptr = -1;
      last_ptr = -1;
      context_asid = 0;
      redirect_pending = 0;
      prediction_reads.delete();
      loop_prediction.delete();
      loop_counted.delete();
    end else begin
      take_predictions();
      for (int lane = 0; lane < 8; lane++) if (cm_valid[lane]) take_commit(lane);
      if (dlv_valid[0] && dlv_ready && !rd_valid)
        for (int lane = 0; lane < 8 && dlv_valid[lane]; lane++) take_delivery(lane);
      take_walks();
      take_reads_axi();
      if (rd_valid) take_redirect();
    end
  end

  // Read the low word of a performance counter
  task automatic read_counter(input logic [11:0] addr, output longint value);
    logic [31:0] data;
    bit slverr;
    tb.apb.read(addr, data, slverr);
    if (slverr) tb_error($sformatf("reach: counter at %h answered with PSLVERR", addr));
    value = longint'(data);
  endtask

  // Read the cut-end counters, which a run that ended in reset cannot answer
  task automatic read_end_counters(input bit with_false_hits, output bit counters_read, output longint false_hits,
                                   output longint cut_ends);
    counters_read = 0;
    false_hits = 0;
    cut_ends = 0;
    if (!rst_n) begin
      tb_error("reach: the run ended in reset, counters not read");
      return;
    end
    if (with_false_hits) read_counter(REG_IFU_FALSE_HITS, false_hits);
    read_counter(REG_IFU_CUT_ENDS, cut_ends);
    counters_read = 1;
  endtask

  // Print what the scenario reached, and fail when it reached nothing
  task automatic report();
    case (kind)
      "pair_end": begin
        longint false_hits, cut_ends;
        bit counters_read;
        int taken_total = 0, cut_total = 0;
        foreach (pair_ends[i]) begin
          $display("reached: %s blocks at %h ended after the fused pair at %h (kind %0d) on a stale %s: %0d of %0d first runs after fence.i",
                   pair_ends[i].name, pair_ends[i].block, pair_ends[i].pair, pair_ends[i].fusion,
                   pair_ends[i].cut ? "fall-through" : "taken offset", pair_ends[i].count, pair_ends[i].firsts);
          if (pair_ends[i].count == 0)
            tb_error($sformatf("reach: %s never ended after its fused pair on a stale prediction", pair_ends[i].name));
          if (pair_ends[i].cut) cut_total += pair_ends[i].count;
          else taken_total += pair_ends[i].count;
        end
        read_end_counters(1, counters_read, false_hits, cut_ends);
        if (counters_read) begin
          $display("reached: IFU_FALSE_HITS %0d for %0d stale taken offsets in a pair, IFU_CUT_ENDS %0d for %0d stale fall-throughs in a pair",
                   false_hits, taken_total, cut_ends, cut_total);
          if (false_hits < taken_total) tb_error("reach: IFU_FALSE_HITS is below the false hits of the pairs");
          if (cut_ends < cut_total) tb_error("reach: IFU_CUT_ENDS is below the cut ends of the pairs");
        end
      end
      "stale_fall_through": begin
        foreach (cuts[i]) begin
          $display("reached: %s blocks at %h cut after a stale fall-through to %h: %0d", cuts[i].name,
                   cuts[i].block, cuts[i].stale_next, cuts[i].count);
          if (cuts[i].count == 0) tb_error($sformatf("reach: %s was never reached", cuts[i].name));
        end
      end
      "spill_override": begin
        $display("reached: redirects to %h whose next entry skipped the spill: %0d, %s: %0d", sym_block,
                 skips_after_redirect, "right after a taken pass and predicted not taken", skips_after_override);
        if (skips_after_override == 0) tb_error("reach: no sequential override after a redirect was reached");
      end
      "asid_walk": begin
        $display("reached: walks of %h across an ASID switch: %0d, not yet accepted: %0d, %s: %0d", sym_window,
                 walks_crossed, walks_crossed_waiting, "ops committed from their translation", own_window_ops);
        if (walks_crossed_waiting == 0 || own_window_ops == 0)
          tb_error("reach: no walk waiting across an ASID switch was reached");
      end
      "sfence_walk": begin
        $display("reached: walks of %h at an sfence.vma of their ASID: %0d, stale: %0d, %s: %0d", sym_window,
                 walks_cut, walks_cut_stale, "ops committed after a stale answer", window_ops_after_cut);
        if (walks_cut_stale == 0 || window_ops_after_cut == 0)
          tb_error("reach: no stale walk cut by an sfence.vma was reached");
      end
      "noncanonical": begin
        string text = "";
        bit target_seen = 0;
        foreach (fault_pcs[i]) begin
          text = {text, $sformatf(" %h", fault_pcs[i])};
          if (fault_pcs[i] == 64'h0010_0000_0040_0000) target_seen = 1;
        end
        $display("reached: cause 12 faults beyond 50 bits: %0d, traps taken: %0d, PCs:%s", fault_ops, fault_traps,
                 text);
        if (fault_traps == 0 || !target_seen) tb_error("reach: no trap at 0x0010_0000_0040_0000 was reached");
      end
      "split_fault": begin
        string text = "";
        foreach (split_by_offset[offset]) text = {text, $sformatf(" %0d: %0d", offset, split_by_offset[offset])};
        $display("reached: second-half page faults at %h with traps: %0d, by offset:%s", sym_split, split_traps,
                 text);
        if (split_traps == 0 || !split_by_offset.exists(0) || !split_by_offset.exists(15))
          tb_error("reach: the split fault was not reached at offsets 0 and 15");
      end
      "pair_split": begin
        longint false_hits, cut_ends;
        bit counters_read;
        int cut_total = 0;
        foreach (splits[i]) begin
          $display("reached: %s, block at %h and %0d copies: entries predicted not taken into the fused pair at offset %0d and cut after it: %0d (at least %0d), not cut: %0d",
                   splits[i].name, splits[i].block, (splits[i].last - splits[i].block) / 64,
                   splits[i].pair - splits[i].block, splits[i].cut, reach_min, splits[i].uncut);
          if (splits[i].cut < reach_min)
            tb_error($sformatf("reach: too few %s entries cut after their fused pair", splits[i].name));
          cut_total += splits[i].cut;
        end
        read_end_counters(0, counters_read, false_hits, cut_ends);
        if (counters_read) begin
          $display("reached: IFU_CUT_ENDS %0d for %0d entries cut after a fused pair", cut_ends, cut_total);
          if (cut_ends < cut_total) tb_error("reach: IFU_CUT_ENDS is below the entries cut after a fused pair");
        end
      end
      "pair_block_end": begin
        longint false_hits, cut_ends;
        bit counters_read;
        $display("reached: committed passes %0d, with both branches taken: %0d, with both not taken after one of those: %0d",
                 loop_passes, loop_both_taken, loop_both_fell_after);
        $display("reached: entries from %h predicted not taken with their end at the call pair: %0d (at least %0d), %0d before the pair, %0d past its start",
                 sym_block, loop_before_pair + loop_cut_at_pair, reach_min, loop_before_pair, loop_cut_at_pair);
        if (loop_before_pair + loop_cut_at_pair < reach_min)
          tb_error("reach: too few entries from the loop start predicted not taken with their end at the call pair");

        // Bound the cut ends, which an end inside the pair costs on every such pass
        if (cut_end_permille >= 0) begin
          read_end_counters(0, counters_read, false_hits, cut_ends);
          if (counters_read) begin
            $display("reached: IFU_CUT_ENDS %0d and entries ended past the call's start %0d in %0d passes (at most %0d per 1000 passes)",
                     cut_ends, loop_cut_at_pair, loop_passes, cut_end_permille);
            if (loop_passes == 0) tb_error("reach: no pass of the loop committed");
            if (cut_ends * 1000 > longint'(cut_end_permille) * loop_passes)
              tb_error("reach: IFU_CUT_ENDS is above its bound per pass of the loop");
            if (longint'(loop_cut_at_pair) * 1000 > longint'(cut_end_permille) * loop_passes)
              tb_error("reach: too many entries from the loop start end past the call's start");
          end
        end
      end
      "fence_inflight": begin
        $display("reached: fence.i redirects: %0d, with reads in flight: %0d, with a stale fill in flight: %0d",
                 fence_redirects, fence_with_reads, fence_with_stale_reads);
        if (fence_with_stale_reads == 0) tb_error("reach: no fence.i met a stale fill in flight");
      end
      default: ;
    endcase
  endtask

endmodule
