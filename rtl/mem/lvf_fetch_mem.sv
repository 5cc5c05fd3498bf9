// Fetch memory side: ITLB, PMP and instruction cache

module lvf_fetch_mem
  import lvf_pkg::*;
  import lvf_mem_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  init_done,
    input  lvf_pkg::cfg_enable_t  cfg,
    input  lvf_pkg::be_redirect_t be_redirect,
           lvf_fetch_mem_if.mem   ifu,
    output lvf_pkg::mem_events_t  events,

    // Prefetch requests from the FTQ
    input  logic              pf_req_valid,
    output logic              pf_req_ready,
    input  lvf_pkg::ftq_ptr_t pf_req_ptr,
    input  lvf_pkg::vaddr_t   pf_req_start_pc,

    // Page walker
    output logic        ptw_req_valid,
    input  logic        ptw_req_ready,
    output logic        ptw_req_id,
    output logic [35:0] ptw_req_vpn,
    output logic [ 3:0] ptw_req_mode,
    output logic [15:0] ptw_req_asid,
    output logic [43:0] ptw_req_root_ppn,
    input  logic        ptw_resp_valid,
    input  logic        ptw_resp_id,
    input  logic [35:0] ptw_resp_ppn,
    input  logic [ 1:0] ptw_resp_level,
    input  logic        ptw_resp_x,
    input  logic        ptw_resp_u,
    input  logic        ptw_resp_g,
    input  logic [ 1:0] ptw_resp_fault,

    // AXI4 read master
    output logic         axi_arvalid,
    input  logic         axi_arready,
    output logic [  1:0] axi_arid,
    output logic [ 47:0] axi_araddr,
    output logic [  7:0] axi_arlen,
    output logic [  2:0] axi_arsize,
    output logic [  1:0] axi_arburst,
    output logic [  3:0] axi_arcache,
    output logic [  2:0] axi_arprot,
    input  logic         axi_rvalid,
    output logic         axi_rready,
    input  logic [  1:0] axi_rid,
    input  logic [255:0] axi_rdata,
    input  logic [  1:0] axi_rresp,
    input  logic         axi_rlast
);

  logic       parity_error;

  // Context, loaded with every redirect
  fetch_ctx_t ctx_q;
  logic       ctx_load_q;
  logic       fence_i;
  logic       sfence;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ctx_q <= '0;
      ctx_q.priv <= PRIV_M;
      ctx_q.satp_mode <= SATP_BARE;
      ctx_load_q <= 1'b0;
    end else begin
      ctx_load_q <= be_redirect.valid;
      if (be_redirect.valid) ctx_q <= be_redirect.ctx;
    end
  end

  assign fence_i = be_redirect.valid && be_redirect.fence_i;
  assign sfence  = be_redirect.valid && be_redirect.sfence.valid;

  logic ctx_translate;

  assign ctx_translate = (ctx_q.priv != PRIV_M) &&
      ((ctx_q.satp_mode == SATP_SV39) || (ctx_q.satp_mode == SATP_SV48));

  // Pipeline registers
  logic                                      f1_valid_q;
  logic                                      f1_new_q;
  rq_idx_t                                   f1_idx_q;
  ftq_ptr_t                                  f1_ptr_q;
  vaddr_t                                    f1_vaddr_q;
  logic                                      f1_lookup_q;

  logic                                      f2_valid_q;
  rq_idx_t                                   f2_idx_q;
  ftq_ptr_t                                  f2_ptr_q;
  vaddr_t                                    f2_vaddr_q;
  itlb_result_t [      LINES-1:0]            f2_tlb_q;
  vpn_t                                      f2_next_vpn_q;
  logic                                      f2_stale_q;
  logic                                      f2_translate_q;

  // Unit connections
  logic                                      rq_space;
  rq_idx_t                                   rq_push_idx;
  rq_idx_t                                   rq_head;
  logic                                      replay_valid;
  rq_idx_t                                   replay_idx;
  ftq_ptr_t                                  replay_ptr;
  vaddr_t                                    replay_vaddr;
  logic         [   RQ_DEPTH-1:0][LINES-1:0] rq_axi_error;
  line_fault_t  [   RQ_DEPTH-1:0][LINES-1:0] rq_walk_fault;
  logic         [   RQ_DEPTH-1:0]            rq_pending;
  logic         [   RQ_DEPTH-1:0]            rq_served;

  itlb_result_t [      LINES-1:0]            tlb_result;
  logic                                      walk_ready;
  logic                                      walk_done;
  line_fault_t                               walk_result;
  logic                                      pf_tlb_valid;
  vaddr_t                                    pf_tlb_vaddr;
  itlb_result_t                              pf_tlb_result;
  logic                                      pf_walk_valid;
  vpn_t                                      pf_walk_vpn;
  logic                                      pf_walk_ready;
  logic                                      probe_free;
  logic                                      probe_read;
  set_t                                      probe_set;
  ppn_t                                      probe_ppn;
  logic                                      probe_hit;
  line_addr_t                                pf_line;
  logic                                      pf_mshr_valid;
  mshr_key_t                                 pf_mshr_key;

  logic         [        LINES:0]            pmp_allow;

  logic         [      LINES-1:0]            cache_hit;
  logic         [      LINES-1:0]            cache_parity;
  logic         [WINDOW_BITS-1:0]            cache_window;

  mshr_grant_t  [      LINES-1:0]            grant;
  logic                                      pf_present;
  logic                                      pf_alloc;
  logic         [      MSHRS-1:0]            mshr_done;
  logic         [      MSHRS-1:0]            mshr_error;
  logic                                      fill_valid;
  mshr_id_t                                  fill_id;
  mshr_key_t                                 fill_key;
  logic                                      line_valid;
  mshr_key_t                                 line_key;
  logic         [  LINE_BITS-1:0]            line_data;

  logic                                      ar_req_valid;
  mshr_id_t                                  ar_req_id;
  line_addr_t                                ar_req_line;
  logic                                      ar_req_user;
  logic                                      ar_req_take;
  logic                                      ar_done;
  mshr_id_t                                  ar_done_id;
  logic                                      beat_valid;
  mshr_id_t                                  beat_id;
  logic         [ AXI_DATA_W-1:0]            beat_data;
  logic                                      beat_error;

  // F1: translate both pages and read both lines
  logic                                      f1_page_cross;
  vaddr_t                                    f1_next_page;
  itlb_result_t [      LINES-1:0]            f1_tlb;
  rq_idx_t                                   f1_idx;
  logic                                      f1_killed;
  logic                                      f1_read;
  logic                                      f1_free;

  assign f1_page_cross = &f1_vaddr_q[11:LINE_OFFSET_W-1];
  assign f1_next_page = {f1_vaddr_q[VADDR_W-1:12] + VPAGE_W'(1), 12'h000};

  assign f1_tlb[0] = tlb_result[0];
  assign f1_tlb[1] = f1_page_cross ? tlb_result[1] : tlb_result[0];

  // Kills of this cycle reach only the stage valid flags, the room check and the response. The
  // request queue drops its killed requests one cycle later.
  function automatic logic kill_now(ftq_ptr_t ptr, logic kill_all, logic kill_valid,
                                    ftq_ptr_t kill_ptr);
    return kill_all || (kill_valid && ftq_younger(ptr, kill_ptr));
  endfunction

  // F2 state needed by F1 and F0
  logic f2_killed;
  logic f2_head;
  logic f2_hold;
  logic f2_stall;

  assign f2_killed = f2_valid_q && kill_now(f2_ptr_q, ifu.kill_all, ifu.kill_valid, ifu.kill_ptr);
  // A request that the micro-op cache served leaves F2 without an answer, so it is never held
  logic f2_served;

  assign f2_served = rq_served[f2_idx_q];
  assign f2_head   = (f2_idx_q == rq_head);
  assign f2_hold   = f2_head && !ifu.resp_ready && !f2_served;
  assign f2_stall  = f2_valid_q && f2_hold;

  // A fill owns the arrays for its cycle, and a held response owns the read data
  assign f1_killed = f1_valid_q &&
      kill_now(f1_ptr_q, ifu.kill_all, ifu.kill_valid, ifu.kill_ptr);
  assign f1_read   = f1_valid_q && !fill_valid && !f2_stall;
  assign f1_free   = !f1_valid_q || f1_read || f1_killed;

  // A new request takes its queue slot in its first F1 cycle
  assign f1_idx    = f1_new_q ? rq_push_idx : f1_idx_q;

  // F0: a replay goes ahead of a new request
  logic replay_take;
  logic accept;

  assign replay_take = replay_valid && f1_free;
  assign ifu.req_ready = rst_n && init_done && !replay_valid && rq_space && f1_free;
  assign accept = ifu.req_valid && ifu.req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_valid_q <= 1'b0;
    end else if (replay_take || accept) begin
      f1_valid_q <= 1'b1;
    end else if (f1_read || f1_killed) begin
      f1_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f1_new_q <= 1'b0;
    end else if (replay_take || accept) begin
      f1_new_q <= accept && !replay_take;
    end else begin
      f1_new_q <= 1'b0;
    end
  end

  // Load the request fields whenever F1 is free, so that the IFU's valid stays off their enables
  always_ff @(posedge clk) begin
    if (replay_take) begin
      f1_idx_q   <= replay_idx;
      f1_ptr_q   <= replay_ptr;
      f1_vaddr_q <= replay_vaddr;
    end else if (f1_free) begin
      f1_ptr_q    <= ifu.req_ptr;
      f1_vaddr_q  <= ifu.req_vaddr;
      f1_lookup_q <= ifu.req_lookup;
    end else begin
      f1_idx_q <= f1_idx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
    end else if (f1_read) begin
      f2_valid_q <= !f1_killed;
    end else if (!f2_stall || f2_killed) begin
      f2_valid_q <= 1'b0;
    end
  end

  // Mark F2 stale when a fill lands while it is held, because the MSHR that brought its line may
  // already be free. Its misses then replay instead of allocating.
  always_ff @(posedge clk) begin
    if (!rst_n || f1_read) begin
      f2_stale_q <= 1'b0;
    end else if (fill_valid) begin
      f2_stale_q <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (f1_read) begin
      f2_idx_q <= f1_idx;
      f2_ptr_q <= f1_ptr_q;
      f2_vaddr_q <= f1_vaddr_q;
      f2_tlb_q <= f1_tlb;
      f2_next_vpn_q <= f1_next_page[12+:VPN_W];
      f2_translate_q <= ctx_translate;
    end
  end

  // F2: per-line results in priority order
  set_t       [LINES-1:0] f2_set;
  line_addr_t [LINES-1:0] f2_line;
  logic       [LINES-1:0] exc;
  exc_cause_e [LINES-1:0] cause;
  logic       [LINES-1:0] need_walk;
  logic       [LINES-1:0] lookup;
  logic       [LINES-1:0] line_ok;
  logic       [LINES-1:0] need_fill;

  assign f2_set[0] = f2_vaddr_q[LINE_OFFSET_W+:SET_W];
  assign f2_set[1] = f2_set[0] + set_t'(1);

  always_comb begin
    for (int l = 0; l < LINES; l++) begin
      logic        walk_fault;
      line_fault_t recorded;
      recorded = rq_walk_fault[f2_idx_q][l];
      walk_fault = f2_tlb_q[l].miss && recorded.valid;
      f2_line[l] = {f2_tlb_q[l].ppn, f2_set[l][PAGE_LINE_W-1:0]};
      exc[l] = f2_tlb_q[l].exc_valid || walk_fault ||
          (!f2_tlb_q[l].miss && (!pmp_allow[l] || rq_axi_error[f2_idx_q][l]));
      if (f2_tlb_q[l].exc_valid) cause[l] = f2_tlb_q[l].exc_cause;
      else if (walk_fault) cause[l] = recorded.cause;
      else cause[l] = EXC_INST_ACCESS;
      need_walk[l] = f2_tlb_q[l].miss && !recorded.valid;
      lookup[l] = !f2_tlb_q[l].miss && !exc[l];
      line_ok[l] = lookup[l] && cache_hit[l];
      need_fill[l] = lookup[l] && !cache_hit[l];
    end
  end

  // Line 1 counts only for a crossing window whose line 0 is usable
  logic             f2_cross;
  logic             line1_on;
  logic [LINES-1:0] used;
  logic             complete;

  assign f2_cross = f2_vaddr_q[LINE_OFFSET_W-1];
  assign line1_on = f2_cross && lookup[0];
  assign used = {line1_on && lookup[1], lookup[0]};
  assign complete = (exc[0] || line_ok[0]) && (!line1_on || exc[1] || line_ok[1]);

  // Answer only the oldest request
  logic resp_valid;
  logic answer;
  logic f2_done;
  logic f2_parked;
  logic f2_act;
  logic fire;
  logic to_wait;

  // Park a request whose micro-op lookup is undecided when it cannot be answered, so that a
  // block that hits never starts a miss or waits for one. The early report of this cycle comes
  // from flops, so it is taken at once.
  assign f2_parked = rq_pending[f2_idx_q] && !complete &&
      !(ifu.uop_miss_valid && ifu.uop_miss_ptr == f2_ptr_q);

  // The queue takes an answer that this cycle's kill suppresses as answered, which removes the
  // request just as the kill would, and keeps the kill off the queue's state. A served request
  // leaves as if answered, without a response.
  assign resp_valid = rst_n && f2_valid_q && f2_head && !f2_killed && complete && !f2_served;
  assign answer = f2_valid_q && f2_head && ((complete && ifu.resp_ready) || f2_served);
  assign fire = f2_valid_q && !f2_stall;
  assign to_wait = fire && !answer;

  // Let a lookup that leaves F2 update the cache and MSHRs even when this cycle's kill removes it.
  // The kill then reaches only the response and the request queue, which keeps the redirect off
  // the array and MSHR state. A parked or served request acts on nothing.
  assign f2_done = f2_valid_q && !f2_hold;
  assign f2_act = f2_done && !f2_parked && !f2_served;

  assign ifu.resp_valid = resp_valid;
  assign ifu.resp_ptr = f2_ptr_q;
  assign ifu.resp_vaddr = f2_vaddr_q;
  assign ifu.resp_data = cache_window;
  assign ifu.resp_exc_valid[0] = exc[0];
  assign ifu.resp_exc_cause[0] = cause[0];
  assign ifu.resp_exc_valid[1] = f2_cross && (exc[0] || (line1_on && exc[1]));
  assign ifu.resp_exc_cause[1] = exc[0] ? cause[0] : cause[1];
  assign ifu.resp_global = f2_tlb_q[0].global_page;

  // Send the misses of a request that waits
  logic             walk_want;
  logic             walk_line;
  logic [LINES-1:0] fill_want;
  logic             any_mshr_done;

  // A line that needs a walk or a fill leaves the request incomplete, so these do not wait for
  // the answer logic
  assign walk_want = fire && !f2_parked && !f2_served &&
      (need_walk[0] || (line1_on && need_walk[1]));
  assign walk_line = !need_walk[0];
  assign fill_want = {LINES{f2_act && !f2_stale_q}} & need_fill & {line1_on, 1'b1};
  assign any_mshr_done = mshr_done != '0;

  line_wait_t [LINES-1:0] line_wait;
  logic       [LINES-1:0] line_axi_error;
  logic                   retry;

  always_comb begin
    retry = 1'b0;
    for (int l = 0; l < LINES; l++) begin
      line_wait[l].valid = fill_want[l] && grant[l].wait_valid;
      line_wait[l].id = grant[l].wait_id;
      line_axi_error[l] = fill_want[l] && grant[l].done_error;
      retry = retry || (fill_want[l] && grant[l].full && !any_mshr_done);
    end
  end

  // Request queue
  lvf_fetch_rq u_rq (
      .clk             (clk),
      .rst_n           (rst_n),
      .push            (f1_valid_q && f1_new_q),
      .push_ptr        (f1_ptr_q),
      .push_vaddr      (f1_vaddr_q),
      .push_lookup     (f1_lookup_q),
      .push_idx        (rq_push_idx),
      .space           (rq_space),
      .head            (rq_head),
      .replay_valid    (replay_valid),
      .replay_idx      (replay_idx),
      .replay_ptr      (replay_ptr),
      .replay_vaddr    (replay_vaddr),
      .replay_take     (replay_take),
      .f2_idx          (f2_idx_q),
      .f2_answer       (answer),
      .f2_wait         (to_wait),
      .f2_line_wait    (line_wait),
      .f2_axi_error    (line_axi_error),
      .f2_retry        (retry),
      .f2_walk_wait    (walk_want && !walk_done),
      .f2_park         (f2_parked),
      .axi_error       (rq_axi_error),
      .walk_fault      (rq_walk_fault),
      .walk_issue      (walk_want && walk_ready),
      .walk_issue_lines(walk_line ? 2'b10 : 2'b01),
      .walk_done       (walk_done),
      .walk_result     (walk_result),
      .mshr_done       (mshr_done),
      .mshr_error      (mshr_error),
      .kill_valid      (ifu.kill_valid),
      .kill_all        (ifu.kill_all),
      .kill_ptr        (ifu.kill_ptr),
      .uop_enable      (cfg.uop_cache),
      .uop_valid       (ifu.uop_valid),
      .uop_ptr         (ifu.uop_ptr),
      .uop_hit         (ifu.uop_hit),
      .uop_miss_valid  (ifu.uop_miss_valid),
      .uop_miss_ptr    (ifu.uop_miss_ptr),
      .pending         (rq_pending),
      .served          (rq_served)
  );

  // ITLB
  lvf_itlb u_itlb (
      .clk              (clk),
      .rst_n            (rst_n),
      .priv             (ctx_q.priv),
      .satp_mode        (ctx_q.satp_mode),
      .satp_asid        (ctx_q.satp_asid),
      .satp_ppn         (ctx_q.satp_ppn),
      .sfence_valid     (sfence),
      .sfence_addr_valid(be_redirect.sfence.addr_valid),
      .sfence_asid_valid(be_redirect.sfence.asid_valid),
      .sfence_vpn       (be_redirect.sfence.addr[12+:VPN_W]),
      .sfence_asid      (be_redirect.sfence.asid),
      .lookup_valid     ({f1_valid_q && f1_page_cross, f1_valid_q}),
      .lookup_vaddr     ({f1_next_page, f1_vaddr_q}),
      .lookup_result    (tlb_result),
      .demand_walk_valid(walk_want),
      .demand_walk_vpn  (walk_line ? f2_next_vpn_q : f2_vaddr_q[12+:VPN_W]),
      .demand_walk_ready(walk_ready),
      .demand_walk_done (walk_done),
      .demand_walk_fault(walk_result),
      .pf_lookup_valid  (pf_tlb_valid),
      .pf_lookup_vaddr  (pf_tlb_vaddr),
      .pf_lookup_result (pf_tlb_result),
      .pf_walk_valid    (pf_walk_valid),
      .pf_walk_vpn      (pf_walk_vpn),
      .pf_walk_ready    (pf_walk_ready),
      .ptw_req_valid    (ptw_req_valid),
      .ptw_req_ready    (ptw_req_ready),
      .ptw_req_id       (ptw_req_id),
      .ptw_req_vpn      (ptw_req_vpn),
      .ptw_req_mode     (ptw_req_mode),
      .ptw_req_asid     (ptw_req_asid),
      .ptw_req_root_ppn (ptw_req_root_ppn),
      .ptw_resp_valid   (ptw_resp_valid),
      .ptw_resp_id      (ptw_resp_id),
      .ptw_resp_ppn     (ptw_resp_ppn),
      .ptw_resp_level   (ptw_resp_level),
      .ptw_resp_x       (ptw_resp_x),
      .ptw_resp_u       (ptw_resp_u),
      .ptw_resp_g       (ptw_resp_g),
      .ptw_resp_fault   (ptw_resp_fault)
  );

  // PMP, decoded in the cycle after the context loads
  lvf_pmp #(
      .PORTS(LINES + 1)
  ) u_pmp (
      .clk      (clk),
      .rst_n    (rst_n),
      .load     (ctx_load_q),
      .priv     (ctx_q.priv),
      .pmpcfg   (ctx_q.pmpcfg),
      .pmpaddr  (ctx_q.pmpaddr),
      .line_addr({pf_line, f2_line}),
      .allow    (pmp_allow)
  );

  // Cache arrays
  lvf_icache u_icache (
      .clk         (clk),
      .rst_n       (rst_n),
      .init_done   (init_done),
      .fence_i     (fence_i),
      .read        (f1_read),
      .read_addr   (f1_vaddr_q[SET_W+LINE_OFFSET_W-1:1]),
      .f2_ppn      ({f2_tlb_q[1].ppn, f2_tlb_q[0].ppn}),
      .f2_hit      (cache_hit),
      .f2_parity   (cache_parity),
      .f2_window   (cache_window),
      .f2_done     (f2_act),
      .f2_used     (used),
      .parity_error(parity_error),
      .line_valid  (line_valid),
      .line_key    (line_key),
      .line_data   (line_data),
      .fill_valid  (fill_valid),
      .probe_read  (probe_read),
      .probe_set   (probe_set),
      .probe_ppn   (probe_ppn),
      .probe_hit   (probe_hit)
  );

  // Miss registers
  lvf_icache_mshr u_mshr (
      .clk         (clk),
      .rst_n       (rst_n),
      .fence_i     (fence_i),
      .dm_valid    (fill_want),
      .dm_pending  ({f2_valid_q && f2_cross, f2_valid_q}),
      .dm_key      ({{f2_tlb_q[1].ppn, f2_set[1]}, {f2_tlb_q[0].ppn, f2_set[0]}}),
      .dm_user     (ctx_q.priv == PRIV_U),
      .dm_grant    (grant),
      .pf_valid    (pf_mshr_valid),
      .pf_key      (pf_mshr_key),
      .pf_user     (ctx_q.priv == PRIV_U),
      .pf_present  (pf_present),
      .pf_alloc    (pf_alloc),
      .ar_req_valid(ar_req_valid),
      .ar_req_id   (ar_req_id),
      .ar_req_line (ar_req_line),
      .ar_req_user (ar_req_user),
      .ar_req_take (ar_req_take),
      .ar_done     (ar_done),
      .ar_done_id  (ar_done_id),
      .beat_valid  (beat_valid),
      .beat_id     (beat_id),
      .beat_data   (beat_data),
      .beat_error  (beat_error),
      .line_valid  (line_valid),
      .line_key    (line_key),
      .line_data   (line_data),
      .fill_valid  (fill_valid),
      .fill_id     (fill_id),
      .fill_key    (fill_key),
      .done        (mshr_done),
      .done_error  (mshr_error)
  );

  lvf_axi_read u_axi (
      .clk         (clk),
      .rst_n       (rst_n),
      .ar_req_valid(ar_req_valid),
      .ar_req_id   (ar_req_id),
      .ar_req_line (ar_req_line),
      .ar_req_user (ar_req_user),
      .ar_req_take (ar_req_take),
      .ar_done     (ar_done),
      .ar_done_id  (ar_done_id),
      .beat_valid  (beat_valid),
      .beat_id     (beat_id),
      .beat_data   (beat_data),
      .beat_error  (beat_error),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arcache (axi_arcache),
      .axi_arprot  (axi_arprot),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast)
  );

  // Prefetcher, probing the tags only in cycles the demand path leaves free. The oldest request in
  // F2 can be held and keeps reading the tag outputs, so the probe waits for it too.
  assign probe_free = !f1_valid_q && !(f2_valid_q && f2_head) && !fill_valid && init_done;

  lvf_prefetch u_prefetch (
      .clk            (clk),
      .rst_n          (rst_n),
      .enable         (cfg.prefetch && init_done),
      .flush          (be_redirect.valid),
      .pf_req_valid   (pf_req_valid),
      .pf_req_ready   (pf_req_ready),
      .pf_req_ptr     (pf_req_ptr),
      .pf_req_start_pc(pf_req_start_pc),
      .demand_valid   (accept),
      .demand_ptr     (ifu.req_ptr),
      .tlb_valid      (pf_tlb_valid),
      .tlb_vaddr      (pf_tlb_vaddr),
      .tlb_result     (pf_tlb_result),
      .walk_valid     (pf_walk_valid),
      .walk_vpn       (pf_walk_vpn),
      .walk_ready     (pf_walk_ready),
      .probe_free     (probe_free),
      .probe_read     (probe_read),
      .probe_set      (probe_set),
      .probe_ppn      (probe_ppn),
      .probe_hit      (probe_hit),
      .pmp_line       (pf_line),
      .pmp_allow      (pmp_allow[LINES]),
      .fill_valid     (fill_valid),
      .fill_key       (fill_key),
      .mshr_valid     (pf_mshr_valid),
      .mshr_key       (pf_mshr_key),
      .mshr_present   (pf_present),
      .mshr_alloc     (pf_alloc)
  );

  // Events for the performance counters
  logic lookup_done;
  logic page_cross;

  assign lookup_done = f2_act && lookup[0];
  assign page_cross  = &f2_vaddr_q[11:LINE_OFFSET_W-1];

  always_comb begin
    events = '0;
    events.icache_lookup = lookup_done;
    events.icache_miss = lookup_done && ((used & ~cache_hit) != '0);
    events.itlb_lookup[0] = f2_act && f2_translate_q;
    events.itlb_lookup[1] = f2_act && f2_translate_q && page_cross && lookup[0];
    events.itlb_miss[0] = events.itlb_lookup[0] && f2_tlb_q[0].miss;
    events.itlb_miss[1] = events.itlb_lookup[1] && f2_tlb_q[1].miss;
    events.walk = ptw_req_valid && ptw_req_ready;
    events.prefetch = pf_alloc;
    events.parity_error = parity_error;
  end

  // Inputs and outputs kept for the other units
  logic unused_ports;
  assign unused_ports = ^{cfg, be_redirect.kind, be_redirect.ptr, be_redirect.offset,
      be_redirect.target, be_redirect.taken, be_redirect.sfence.addr[XLEN-1:12+VPN_W],
      be_redirect.sfence.addr[11:0], pf_req_ptr, fill_id, cache_parity};

endmodule
